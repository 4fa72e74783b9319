// Modify step of a read-modify-write on one 64-bit word
module dsy_data_modify (
    old_data,
    new_data,
    byte_mask,
    data_out
);

  input [63:0] old_data;
  input [63:0] new_data;
  input [7:0] byte_mask;
  output [63:0] data_out;

  genvar i;
  generate
    for (i = 0; i < 8; i = i + 1) begin : gen_byte
      assign data_out[8*i+:8] = byte_mask[i] ? new_data[8*i+:8] : old_data[8*i+:8];
    end
  endgenerate

endmodule
