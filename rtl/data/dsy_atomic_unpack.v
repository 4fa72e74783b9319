// Floating-point operand in the common form of the atomic ALU: the format's own biased
// exponent, widened to eight bits, and the fraction left-aligned to 23 bits
module dsy_atomic_unpack (
    atype,
    value,
    sign,
    exp,
    frac,
    is_nan,
    is_inf
);

  `include "dsy_defs.vh"

  input [ATYPE_W-1:0] atype;
  input [31:0] value;
  output sign;
  output [7:0] exp;
  output [22:0] frac;
  output is_nan;
  output is_inf;

  reg sign_r;
  reg [7:0] exp_r;
  reg [22:0] frac_r;
  reg top_r;

  always @(*) begin
    case (atype)
      ATYPE_F16: begin
        sign_r = value[15];
        exp_r  = {3'd0, value[14:10]};
        frac_r = {value[9:0], 13'd0};
        top_r  = &value[14:10];
      end
      ATYPE_BF16: begin
        sign_r = value[15];
        exp_r  = value[14:7];
        frac_r = {value[6:0], 16'd0};
        top_r  = &value[14:7];
      end
      default: begin
        sign_r = value[31];
        exp_r  = value[30:23];
        frac_r = value[22:0];
        top_r  = &value[30:23];
      end
    endcase
  end

  assign sign   = sign_r;
  assign exp    = exp_r;
  assign frac   = frac_r;
  assign is_nan = top_r && (frac_r != 23'd0);
  assign is_inf = top_r && (frac_r == 23'd0);

endmodule
