// Hsiao (72,64) syndrome decode and single-bit correction
module dsy_secded_dec (
    data_in,
    syndrome,
    data_out,
    err_single,
    err_uncorr
);

  input [63:0] data_in;
  input [7:0] syndrome;
  output [63:0] data_out;
  output err_single;
  output err_uncorr;

  // Same matrix as dsy_secded_enc
  localparam [63:0] ROW0 = 64'hf1000000001fffff;
  localparam [63:0] ROW1 = 64'he300000fffe0003f;
  localparam [63:0] ROW2 = 64'hc7003ff003e007c1;
  localparam [63:0] ROW3 = 64'h8f0fc0f03c207842;
  localparam [63:0] ROW4 = 64'h1f71c711c4438884;
  localparam [63:0] ROW5 = 64'h3eb65926488c9108;
  localparam [63:0] ROW6 = 64'h7cdaaa4a91152210;
  localparam [63:0] ROW7 = 64'hf8ed348d221a4420;

  wire [63:0] flip;
  wire check_bit_err;

  // Data-bit match
  genvar i;
  generate
    for (i = 0; i < 64; i = i + 1) begin : gen_col
      localparam [7:0] COLUMN = {
        ROW7[i], ROW6[i], ROW5[i], ROW4[i], ROW3[i], ROW2[i], ROW1[i], ROW0[i]
      };
      assign flip[i] = (syndrome == COLUMN);
    end
  endgenerate

  // A weight-1 syndrome is a flipped check bit
  assign check_bit_err = (syndrome != 8'd0) && ((syndrome & (syndrome - 8'd1)) == 8'd0);

  assign data_out = data_in ^ flip;
  assign err_single = (|flip) | check_bit_err;
  assign err_uncorr = (syndrome != 8'd0) && !err_single;

endmodule
