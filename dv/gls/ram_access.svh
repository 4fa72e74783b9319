// Stored codewords of the netlist banks: two rows of 256 by three 32-bit columns a word
`define DSY_GLS_COL(b, w, r, c) dut.gen_bank[b].u_bank.u_netlist.ram_w``w``_r``r``_c``c.u_model.mem
`define DSY_GLS_WORD(b, w, r) 72'({ \
    `DSY_GLS_COL(b, w, r, 2)[row[7:0]], \
    `DSY_GLS_COL(b, w, r, 1)[row[7:0]], \
    `DSY_GLS_COL(b, w, r, 0)[row[7:0]] \
})
`define DSY_GLS_FLIP(b, w, r) begin \
    `DSY_GLS_COL(b, w, r, 0)[row[7:0]][31:0] ^= flip[31:0]; \
    `DSY_GLS_COL(b, w, r, 1)[row[7:0]][31:0] ^= flip[63:32]; \
    `DSY_GLS_COL(b, w, r, 2)[row[7:0]][7:0] ^= flip[71:64]; \
end

function automatic logic [71:0] ram_get(int b, int w, int row);
  case ({b[2:0], w[1:0], row[8]})
    6'd0: return `DSY_GLS_WORD(0, 0, 0);
    6'd1: return `DSY_GLS_WORD(0, 0, 1);
    6'd2: return `DSY_GLS_WORD(0, 1, 0);
    6'd3: return `DSY_GLS_WORD(0, 1, 1);
    6'd4: return `DSY_GLS_WORD(0, 2, 0);
    6'd5: return `DSY_GLS_WORD(0, 2, 1);
    6'd6: return `DSY_GLS_WORD(0, 3, 0);
    6'd7: return `DSY_GLS_WORD(0, 3, 1);
    6'd8: return `DSY_GLS_WORD(1, 0, 0);
    6'd9: return `DSY_GLS_WORD(1, 0, 1);
    6'd10: return `DSY_GLS_WORD(1, 1, 0);
    6'd11: return `DSY_GLS_WORD(1, 1, 1);
    6'd12: return `DSY_GLS_WORD(1, 2, 0);
    6'd13: return `DSY_GLS_WORD(1, 2, 1);
    6'd14: return `DSY_GLS_WORD(1, 3, 0);
    6'd15: return `DSY_GLS_WORD(1, 3, 1);
    6'd16: return `DSY_GLS_WORD(2, 0, 0);
    6'd17: return `DSY_GLS_WORD(2, 0, 1);
    6'd18: return `DSY_GLS_WORD(2, 1, 0);
    6'd19: return `DSY_GLS_WORD(2, 1, 1);
    6'd20: return `DSY_GLS_WORD(2, 2, 0);
    6'd21: return `DSY_GLS_WORD(2, 2, 1);
    6'd22: return `DSY_GLS_WORD(2, 3, 0);
    6'd23: return `DSY_GLS_WORD(2, 3, 1);
    6'd24: return `DSY_GLS_WORD(3, 0, 0);
    6'd25: return `DSY_GLS_WORD(3, 0, 1);
    6'd26: return `DSY_GLS_WORD(3, 1, 0);
    6'd27: return `DSY_GLS_WORD(3, 1, 1);
    6'd28: return `DSY_GLS_WORD(3, 2, 0);
    6'd29: return `DSY_GLS_WORD(3, 2, 1);
    6'd30: return `DSY_GLS_WORD(3, 3, 0);
    6'd31: return `DSY_GLS_WORD(3, 3, 1);
    6'd32: return `DSY_GLS_WORD(4, 0, 0);
    6'd33: return `DSY_GLS_WORD(4, 0, 1);
    6'd34: return `DSY_GLS_WORD(4, 1, 0);
    6'd35: return `DSY_GLS_WORD(4, 1, 1);
    6'd36: return `DSY_GLS_WORD(4, 2, 0);
    6'd37: return `DSY_GLS_WORD(4, 2, 1);
    6'd38: return `DSY_GLS_WORD(4, 3, 0);
    6'd39: return `DSY_GLS_WORD(4, 3, 1);
    6'd40: return `DSY_GLS_WORD(5, 0, 0);
    6'd41: return `DSY_GLS_WORD(5, 0, 1);
    6'd42: return `DSY_GLS_WORD(5, 1, 0);
    6'd43: return `DSY_GLS_WORD(5, 1, 1);
    6'd44: return `DSY_GLS_WORD(5, 2, 0);
    6'd45: return `DSY_GLS_WORD(5, 2, 1);
    6'd46: return `DSY_GLS_WORD(5, 3, 0);
    6'd47: return `DSY_GLS_WORD(5, 3, 1);
    6'd48: return `DSY_GLS_WORD(6, 0, 0);
    6'd49: return `DSY_GLS_WORD(6, 0, 1);
    6'd50: return `DSY_GLS_WORD(6, 1, 0);
    6'd51: return `DSY_GLS_WORD(6, 1, 1);
    6'd52: return `DSY_GLS_WORD(6, 2, 0);
    6'd53: return `DSY_GLS_WORD(6, 2, 1);
    6'd54: return `DSY_GLS_WORD(6, 3, 0);
    6'd55: return `DSY_GLS_WORD(6, 3, 1);
    6'd56: return `DSY_GLS_WORD(7, 0, 0);
    6'd57: return `DSY_GLS_WORD(7, 0, 1);
    6'd58: return `DSY_GLS_WORD(7, 1, 0);
    6'd59: return `DSY_GLS_WORD(7, 1, 1);
    6'd60: return `DSY_GLS_WORD(7, 2, 0);
    6'd61: return `DSY_GLS_WORD(7, 2, 1);
    6'd62: return `DSY_GLS_WORD(7, 3, 0);
    default: return `DSY_GLS_WORD(7, 3, 1);
  endcase
endfunction

task automatic ram_flip(int b, int w, int row, logic [71:0] flip);
  case ({b[2:0], w[1:0], row[8]})
    6'd0: `DSY_GLS_FLIP(0, 0, 0)
    6'd1: `DSY_GLS_FLIP(0, 0, 1)
    6'd2: `DSY_GLS_FLIP(0, 1, 0)
    6'd3: `DSY_GLS_FLIP(0, 1, 1)
    6'd4: `DSY_GLS_FLIP(0, 2, 0)
    6'd5: `DSY_GLS_FLIP(0, 2, 1)
    6'd6: `DSY_GLS_FLIP(0, 3, 0)
    6'd7: `DSY_GLS_FLIP(0, 3, 1)
    6'd8: `DSY_GLS_FLIP(1, 0, 0)
    6'd9: `DSY_GLS_FLIP(1, 0, 1)
    6'd10: `DSY_GLS_FLIP(1, 1, 0)
    6'd11: `DSY_GLS_FLIP(1, 1, 1)
    6'd12: `DSY_GLS_FLIP(1, 2, 0)
    6'd13: `DSY_GLS_FLIP(1, 2, 1)
    6'd14: `DSY_GLS_FLIP(1, 3, 0)
    6'd15: `DSY_GLS_FLIP(1, 3, 1)
    6'd16: `DSY_GLS_FLIP(2, 0, 0)
    6'd17: `DSY_GLS_FLIP(2, 0, 1)
    6'd18: `DSY_GLS_FLIP(2, 1, 0)
    6'd19: `DSY_GLS_FLIP(2, 1, 1)
    6'd20: `DSY_GLS_FLIP(2, 2, 0)
    6'd21: `DSY_GLS_FLIP(2, 2, 1)
    6'd22: `DSY_GLS_FLIP(2, 3, 0)
    6'd23: `DSY_GLS_FLIP(2, 3, 1)
    6'd24: `DSY_GLS_FLIP(3, 0, 0)
    6'd25: `DSY_GLS_FLIP(3, 0, 1)
    6'd26: `DSY_GLS_FLIP(3, 1, 0)
    6'd27: `DSY_GLS_FLIP(3, 1, 1)
    6'd28: `DSY_GLS_FLIP(3, 2, 0)
    6'd29: `DSY_GLS_FLIP(3, 2, 1)
    6'd30: `DSY_GLS_FLIP(3, 3, 0)
    6'd31: `DSY_GLS_FLIP(3, 3, 1)
    6'd32: `DSY_GLS_FLIP(4, 0, 0)
    6'd33: `DSY_GLS_FLIP(4, 0, 1)
    6'd34: `DSY_GLS_FLIP(4, 1, 0)
    6'd35: `DSY_GLS_FLIP(4, 1, 1)
    6'd36: `DSY_GLS_FLIP(4, 2, 0)
    6'd37: `DSY_GLS_FLIP(4, 2, 1)
    6'd38: `DSY_GLS_FLIP(4, 3, 0)
    6'd39: `DSY_GLS_FLIP(4, 3, 1)
    6'd40: `DSY_GLS_FLIP(5, 0, 0)
    6'd41: `DSY_GLS_FLIP(5, 0, 1)
    6'd42: `DSY_GLS_FLIP(5, 1, 0)
    6'd43: `DSY_GLS_FLIP(5, 1, 1)
    6'd44: `DSY_GLS_FLIP(5, 2, 0)
    6'd45: `DSY_GLS_FLIP(5, 2, 1)
    6'd46: `DSY_GLS_FLIP(5, 3, 0)
    6'd47: `DSY_GLS_FLIP(5, 3, 1)
    6'd48: `DSY_GLS_FLIP(6, 0, 0)
    6'd49: `DSY_GLS_FLIP(6, 0, 1)
    6'd50: `DSY_GLS_FLIP(6, 1, 0)
    6'd51: `DSY_GLS_FLIP(6, 1, 1)
    6'd52: `DSY_GLS_FLIP(6, 2, 0)
    6'd53: `DSY_GLS_FLIP(6, 2, 1)
    6'd54: `DSY_GLS_FLIP(6, 3, 0)
    6'd55: `DSY_GLS_FLIP(6, 3, 1)
    6'd56: `DSY_GLS_FLIP(7, 0, 0)
    6'd57: `DSY_GLS_FLIP(7, 0, 1)
    6'd58: `DSY_GLS_FLIP(7, 1, 0)
    6'd59: `DSY_GLS_FLIP(7, 1, 1)
    6'd60: `DSY_GLS_FLIP(7, 2, 0)
    6'd61: `DSY_GLS_FLIP(7, 2, 1)
    6'd62: `DSY_GLS_FLIP(7, 3, 0)
    default: `DSY_GLS_FLIP(7, 3, 1)
  endcase
endtask
