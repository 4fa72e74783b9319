--binary
--timing
--assert
--x-assign unique
--x-initial unique
-Wno-fatal
-Wno-lint
-Wno-style
-O2
