// Stored codewords of the netlist banks, nine 8-bit macros to a word
`define DSY_GLS_COL(b, w, c) dut.gen_bank[b].u_bank.u_netlist.ram_w``w``_c``c.u_model.mem
`define DSY_GLS_WORD(b, w) { \
    `DSY_GLS_COL(b, w, 8)[row], \
    `DSY_GLS_COL(b, w, 7)[row], \
    `DSY_GLS_COL(b, w, 6)[row], \
    `DSY_GLS_COL(b, w, 5)[row], \
    `DSY_GLS_COL(b, w, 4)[row], \
    `DSY_GLS_COL(b, w, 3)[row], \
    `DSY_GLS_COL(b, w, 2)[row], \
    `DSY_GLS_COL(b, w, 1)[row], \
    `DSY_GLS_COL(b, w, 0)[row] \
}
`define DSY_GLS_FLIP(b, w) begin \
    `DSY_GLS_COL(b, w, 0)[row] ^= flip[7:0]; \
    `DSY_GLS_COL(b, w, 1)[row] ^= flip[15:8]; \
    `DSY_GLS_COL(b, w, 2)[row] ^= flip[23:16]; \
    `DSY_GLS_COL(b, w, 3)[row] ^= flip[31:24]; \
    `DSY_GLS_COL(b, w, 4)[row] ^= flip[39:32]; \
    `DSY_GLS_COL(b, w, 5)[row] ^= flip[47:40]; \
    `DSY_GLS_COL(b, w, 6)[row] ^= flip[55:48]; \
    `DSY_GLS_COL(b, w, 7)[row] ^= flip[63:56]; \
    `DSY_GLS_COL(b, w, 8)[row] ^= flip[71:64]; \
end

function automatic logic [71:0] ram_get(int b, int w, int row);
  case (b * 4 + w)
    0: return `DSY_GLS_WORD(0, 0);
    1: return `DSY_GLS_WORD(0, 1);
    2: return `DSY_GLS_WORD(0, 2);
    3: return `DSY_GLS_WORD(0, 3);
    4: return `DSY_GLS_WORD(1, 0);
    5: return `DSY_GLS_WORD(1, 1);
    6: return `DSY_GLS_WORD(1, 2);
    7: return `DSY_GLS_WORD(1, 3);
    8: return `DSY_GLS_WORD(2, 0);
    9: return `DSY_GLS_WORD(2, 1);
    10: return `DSY_GLS_WORD(2, 2);
    11: return `DSY_GLS_WORD(2, 3);
    12: return `DSY_GLS_WORD(3, 0);
    13: return `DSY_GLS_WORD(3, 1);
    14: return `DSY_GLS_WORD(3, 2);
    15: return `DSY_GLS_WORD(3, 3);
    16: return `DSY_GLS_WORD(4, 0);
    17: return `DSY_GLS_WORD(4, 1);
    18: return `DSY_GLS_WORD(4, 2);
    19: return `DSY_GLS_WORD(4, 3);
    20: return `DSY_GLS_WORD(5, 0);
    21: return `DSY_GLS_WORD(5, 1);
    22: return `DSY_GLS_WORD(5, 2);
    23: return `DSY_GLS_WORD(5, 3);
    24: return `DSY_GLS_WORD(6, 0);
    25: return `DSY_GLS_WORD(6, 1);
    26: return `DSY_GLS_WORD(6, 2);
    27: return `DSY_GLS_WORD(6, 3);
    28: return `DSY_GLS_WORD(7, 0);
    29: return `DSY_GLS_WORD(7, 1);
    30: return `DSY_GLS_WORD(7, 2);
    default: return `DSY_GLS_WORD(7, 3);
  endcase
endfunction

task automatic ram_flip(int b, int w, int row, logic [71:0] flip);
  case (b * 4 + w)
    0: `DSY_GLS_FLIP(0, 0)
    1: `DSY_GLS_FLIP(0, 1)
    2: `DSY_GLS_FLIP(0, 2)
    3: `DSY_GLS_FLIP(0, 3)
    4: `DSY_GLS_FLIP(1, 0)
    5: `DSY_GLS_FLIP(1, 1)
    6: `DSY_GLS_FLIP(1, 2)
    7: `DSY_GLS_FLIP(1, 3)
    8: `DSY_GLS_FLIP(2, 0)
    9: `DSY_GLS_FLIP(2, 1)
    10: `DSY_GLS_FLIP(2, 2)
    11: `DSY_GLS_FLIP(2, 3)
    12: `DSY_GLS_FLIP(3, 0)
    13: `DSY_GLS_FLIP(3, 1)
    14: `DSY_GLS_FLIP(3, 2)
    15: `DSY_GLS_FLIP(3, 3)
    16: `DSY_GLS_FLIP(4, 0)
    17: `DSY_GLS_FLIP(4, 1)
    18: `DSY_GLS_FLIP(4, 2)
    19: `DSY_GLS_FLIP(4, 3)
    20: `DSY_GLS_FLIP(5, 0)
    21: `DSY_GLS_FLIP(5, 1)
    22: `DSY_GLS_FLIP(5, 2)
    23: `DSY_GLS_FLIP(5, 3)
    24: `DSY_GLS_FLIP(6, 0)
    25: `DSY_GLS_FLIP(6, 1)
    26: `DSY_GLS_FLIP(6, 2)
    27: `DSY_GLS_FLIP(6, 3)
    28: `DSY_GLS_FLIP(7, 0)
    29: `DSY_GLS_FLIP(7, 1)
    30: `DSY_GLS_FLIP(7, 2)
    default: `DSY_GLS_FLIP(7, 3)
  endcase
endtask
