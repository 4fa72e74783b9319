// Hsiao (72,64) check-bit generator
module dsy_secded_enc (
    data,
    check
);

  input [63:0] data;
  output [7:0] check;

  // Row masks of the parity-check matrix. Columns 0 to 55 are the 56 weight-3 patterns
  // in lexicographic order of their set bits, columns 56 to 63 are 8'h1f rotated left
  // by 0 to 7, so every row covers 26 data bits.
  localparam [63:0] ROW0 = 64'hf1000000001fffff;
  localparam [63:0] ROW1 = 64'he300000fffe0003f;
  localparam [63:0] ROW2 = 64'hc7003ff003e007c1;
  localparam [63:0] ROW3 = 64'h8f0fc0f03c207842;
  localparam [63:0] ROW4 = 64'h1f71c711c4438884;
  localparam [63:0] ROW5 = 64'h3eb65926488c9108;
  localparam [63:0] ROW6 = 64'h7cdaaa4a91152210;
  localparam [63:0] ROW7 = 64'hf8ed348d221a4420;

  assign check[0] = ^(data & ROW0);
  assign check[1] = ^(data & ROW1);
  assign check[2] = ^(data & ROW2);
  assign check[3] = ^(data & ROW3);
  assign check[4] = ^(data & ROW4);
  assign check[5] = ^(data & ROW5);
  assign check[6] = ^(data & ROW6);
  assign check[7] = ^(data & ROW7);

endmodule
