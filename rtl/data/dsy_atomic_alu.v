// Atomic ALU of one data bank. It takes the corrected old word and the operand word,
// with the operand in its own byte lanes, and returns the word with the new value in
// those lanes four cycles later. After the input register, integer operations, min and
// max and the floating-point alignment take the first stage, the floating-point add and
// its leading-zero count the second, and normalization, rounding and the merge the third.
module dsy_atomic_alu (
    clk,
    rst_n,
    in_valid,
    in_aop,
    in_atype,
    in_offset,
    in_old,
    in_operand,
    in_cmp,
    out_valid,
    out_word
);

  `include "dsy_defs.vh"

  // Significand with guard, round and sticky bits, and the largest useful alignment
  localparam SIG_W = 27;
  localparam ALIGN_MAX = 27;

  // Canonical quiet NaNs and infinities
  localparam [31:0] F32_QNAN = 32'h7fc0_0000;
  localparam [15:0] F16_QNAN = 16'h7e00;
  localparam [15:0] BF16_QNAN = 16'h7fc0;
  localparam [30:0] F32_INF = 31'h7f80_0000;
  localparam [14:0] F16_INF = 15'h7c00;
  localparam [14:0] BF16_INF = 15'h7f80;

  input clk;
  input rst_n;
  input in_valid;
  input [AOP_W-1:0] in_aop;
  input [ATYPE_W-1:0] in_atype;
  input [2:0] in_offset;
  input [63:0] in_old;
  input [63:0] in_operand;
  input [63:0] in_cmp;
  output out_valid;
  output [63:0] out_word;

  integer i;

  // Input register
  reg at_valid_s1;
  reg [AOP_W-1:0] at_aop_s1;
  reg [ATYPE_W-1:0] at_atype_s1;
  reg [2:0] at_offset_s1;
  reg [63:0] at_old_s1;
  reg [63:0] at_operand_s1;
  reg [63:0] at_cmp_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      at_valid_s1 <= 1'b0;
    end else begin
      at_valid_s1 <= in_valid;
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      at_aop_s1 <= in_aop;
      at_atype_s1 <= in_atype;
      at_offset_s1 <= in_offset;
      at_old_s1 <= in_old;
      at_operand_s1 <= in_operand;
      at_cmp_s1 <= in_cmp;
    end
  end

  // Operands low-aligned
  wire [63:0] at_a_s1 = at_old_s1 >> {at_offset_s1, 3'b000};
  wire [63:0] at_b_s1 = at_operand_s1 >> {at_offset_s1, 3'b000};
  wire at_is64_s1 = (at_atype_s1 == ATYPE_I64);

  // Integer operations
  wire at_signed_s1 = (at_aop_s1 == AOP_SMIN) || (at_aop_s1 == AOP_SMAX);
  wire [64:0] at_a_ext_s1 = at_is64_s1 ? {at_signed_s1 & at_a_s1[63], at_a_s1} :
      {{33{at_signed_s1 & at_a_s1[31]}}, at_a_s1[31:0]};
  wire [64:0] at_b_ext_s1 = at_is64_s1 ? {at_signed_s1 & at_b_s1[63], at_b_s1} :
      {{33{at_signed_s1 & at_b_s1[31]}}, at_b_s1[31:0]};
  wire at_int_lt_s1 = $signed(at_a_ext_s1) < $signed(at_b_ext_s1);
  wire at_cas_eq_s1 = at_is64_s1 ? (at_a_s1 == at_cmp_s1) : (at_a_s1[31:0] == at_cmp_s1[31:0]);
  reg [63:0] at_int_s1;

  always @(*) begin
    case (at_aop_s1)
      AOP_ADD: at_int_s1 = at_a_s1 + at_b_s1;
      AOP_SMIN, AOP_UMIN: at_int_s1 = at_int_lt_s1 ? at_a_s1 : at_b_s1;
      AOP_SMAX, AOP_UMAX: at_int_s1 = at_int_lt_s1 ? at_b_s1 : at_a_s1;
      AOP_AND: at_int_s1 = at_a_s1 & at_b_s1;
      AOP_OR: at_int_s1 = at_a_s1 | at_b_s1;
      AOP_XOR: at_int_s1 = at_a_s1 ^ at_b_s1;
      AOP_XCHG: at_int_s1 = at_b_s1;
      AOP_CAS: at_int_s1 = at_cas_eq_s1 ? at_b_s1 : at_a_s1;
      default: at_int_s1 = at_a_s1;
    endcase
  end

  // Floating-point operands
  wire at_sign_a_s1;
  wire [7:0] at_exp_a_s1;
  wire [22:0] at_frac_a_s1;
  wire at_nan_a_s1;
  wire at_inf_a_s1;
  wire at_sign_b_s1;
  wire [7:0] at_exp_b_s1;
  wire [22:0] at_frac_b_s1;
  wire at_nan_b_s1;
  wire at_inf_b_s1;

  dsy_atomic_unpack u_unpack_a (
      .atype(at_atype_s1),
      .value(at_a_s1[31:0]),
      .sign(at_sign_a_s1),
      .exp(at_exp_a_s1),
      .frac(at_frac_a_s1),
      .is_nan(at_nan_a_s1),
      .is_inf(at_inf_a_s1)
  );

  dsy_atomic_unpack u_unpack_b (
      .atype(at_atype_s1),
      .value(at_b_s1[31:0]),
      .sign(at_sign_b_s1),
      .exp(at_exp_b_s1),
      .frac(at_frac_b_s1),
      .is_nan(at_nan_b_s1),
      .is_inf(at_inf_b_s1)
  );

  wire [30:0] at_mag_a_s1 = {at_exp_a_s1, at_frac_a_s1};
  wire [30:0] at_mag_b_s1 = {at_exp_b_s1, at_frac_b_s1};

  // Minimum and maximum. The key orders every value that is not a NaN, with -0 below +0.
  wire [31:0] at_key_a_s1 = at_sign_a_s1 ? {1'b0, ~at_mag_a_s1} : {1'b1, at_mag_a_s1};
  wire [31:0] at_key_b_s1 = at_sign_b_s1 ? {1'b0, ~at_mag_b_s1} : {1'b1, at_mag_b_s1};
  wire at_key_lt_s1 = at_key_a_s1 < at_key_b_s1;
  wire at_want_min_s1 = (at_aop_s1 == AOP_FMIN);
  wire at_pick_a_s1 = at_want_min_s1 ? at_key_lt_s1 : !at_key_lt_s1;
  reg [31:0] at_qnan_s1;
  reg [31:0] at_minmax_s1;

  always @(*) begin
    case (at_atype_s1)
      ATYPE_F16: at_qnan_s1 = {16'd0, F16_QNAN};
      ATYPE_BF16: at_qnan_s1 = {16'd0, BF16_QNAN};
      default: at_qnan_s1 = F32_QNAN;
    endcase
    if (at_nan_a_s1 && at_nan_b_s1) begin
      at_minmax_s1 = at_qnan_s1;
    end else if (at_nan_a_s1 || (!at_nan_b_s1 && !at_pick_a_s1)) begin
      at_minmax_s1 = at_b_s1[31:0];
    end else begin
      at_minmax_s1 = at_a_s1[31:0];
    end
  end

  // Add: larger magnitude first, smaller one aligned with a sticky bit
  wire at_a_ge_s1 = (at_mag_a_s1 >= at_mag_b_s1);
  wire [7:0] at_eexp_a_s1 = (at_exp_a_s1 == 8'd0) ? 8'd1 : at_exp_a_s1;
  wire [7:0] at_eexp_b_s1 = (at_exp_b_s1 == 8'd0) ? 8'd1 : at_exp_b_s1;
  wire [23:0] at_sig_a_s1 = {at_exp_a_s1 != 8'd0, at_frac_a_s1};
  wire [23:0] at_sig_b_s1 = {at_exp_b_s1 != 8'd0, at_frac_b_s1};
  wire [7:0] at_exp_big_s1 = at_a_ge_s1 ? at_eexp_a_s1 : at_eexp_b_s1;
  wire [7:0] at_exp_small_s1 = at_a_ge_s1 ? at_eexp_b_s1 : at_eexp_a_s1;
  wire [23:0] at_sig_big_s1 = at_a_ge_s1 ? at_sig_a_s1 : at_sig_b_s1;
  wire [23:0] at_sig_small_s1 = at_a_ge_s1 ? at_sig_b_s1 : at_sig_a_s1;
  wire [7:0] at_diff_s1 = at_exp_big_s1 - at_exp_small_s1;
  wire [4:0] at_align_s1 = (at_diff_s1 > ALIGN_MAX) ? ALIGN_MAX[4:0] : at_diff_s1[4:0];
  wire [SIG_W+24-1:0] at_wide_s1 = {at_sig_small_s1, {SIG_W{1'b0}}} >> at_align_s1;
  wire [SIG_W-1:0] at_small_s1 = {at_wide_s1[50:25], at_wide_s1[24] | (|at_wide_s1[23:0])};

  wire at_fnan_s1 = at_nan_a_s1 || at_nan_b_s1 ||
      (at_inf_a_s1 && at_inf_b_s1 && (at_sign_a_s1 != at_sign_b_s1));
  wire at_finf_s1 = at_inf_a_s1 || at_inf_b_s1;
  wire at_finf_sign_s1 = at_inf_a_s1 ? at_sign_a_s1 : at_sign_b_s1;

  // Stage 2 register
  reg at_valid_s2;
  reg [AOP_W-1:0] at_aop_s2;
  reg [ATYPE_W-1:0] at_atype_s2;
  reg [2:0] at_offset_s2;
  reg [63:0] at_old_s2;
  reg [63:0] at_int_s2;
  reg [31:0] at_minmax_s2;
  reg [31:0] at_qnan_s2;
  reg at_fnan_s2;
  reg at_finf_s2;
  reg at_finf_sign_s2;
  reg at_sign_s2;
  reg at_sub_s2;
  reg [7:0] at_exp_s2;
  reg [SIG_W-1:0] at_big_s2;
  reg [SIG_W-1:0] at_small_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      at_valid_s2 <= 1'b0;
    end else begin
      at_valid_s2 <= at_valid_s1;
    end
  end

  always @(posedge clk) begin
    if (at_valid_s1) begin
      at_aop_s2 <= at_aop_s1;
      at_atype_s2 <= at_atype_s1;
      at_offset_s2 <= at_offset_s1;
      at_old_s2 <= at_old_s1;
      at_int_s2 <= at_int_s1;
      at_minmax_s2 <= at_minmax_s1;
      at_qnan_s2 <= at_qnan_s1;
      at_fnan_s2 <= at_fnan_s1;
      at_finf_s2 <= at_finf_s1;
      at_finf_sign_s2 <= at_finf_sign_s1;
      at_sign_s2 <= at_a_ge_s1 ? at_sign_a_s1 : at_sign_b_s1;
      at_sub_s2 <= at_sign_a_s1 ^ at_sign_b_s1;
      at_exp_s2 <= at_exp_big_s1;
      at_big_s2 <= {at_sig_big_s1, 3'b000};
      at_small_s2 <= at_small_s1;
    end
  end

  // Add or subtract, then the leading zeros below the carry bit. The normalizing shift
  // stops at the smallest exponent, which leaves a subnormal result unnormalized.
  wire [SIG_W:0] at_sum_s2 = at_sub_s2 ? ({1'b0, at_big_s2} - {1'b0, at_small_s2}) :
      ({1'b0, at_big_s2} + {1'b0, at_small_s2});
  reg [4:0] at_lz_s2;

  always @(*) begin
    at_lz_s2 = ALIGN_MAX[4:0];
    for (i = 0; i < SIG_W; i = i + 1) begin
      if (at_sum_s2[i]) begin
        at_lz_s2 = SIG_W[4:0] - 5'd1 - i[4:0];
      end
    end
  end

  wire [7:0] at_shift_room_s2 = at_exp_s2 - 8'd1;
  wire [4:0] at_shl_s2 = ({3'd0, at_lz_s2} > at_shift_room_s2) ? at_shift_room_s2[4:0] : at_lz_s2;
  wire [7:0] at_exp_norm_s2 = at_sum_s2[SIG_W] ? (at_exp_s2 + 8'd1) : (at_exp_s2 - {3'd0, at_shl_s2});

  // Stage 3 register
  reg at_valid_s3;
  reg [AOP_W-1:0] at_aop_s3;
  reg [ATYPE_W-1:0] at_atype_s3;
  reg [2:0] at_offset_s3;
  reg [63:0] at_old_s3;
  reg [63:0] at_int_s3;
  reg [31:0] at_minmax_s3;
  reg [31:0] at_qnan_s3;
  reg at_fnan_s3;
  reg at_finf_s3;
  reg at_finf_sign_s3;
  reg at_sign_s3;
  reg at_sub_s3;
  reg [SIG_W:0] at_sum_s3;
  reg [4:0] at_shl_s3;
  reg [7:0] at_exp_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      at_valid_s3 <= 1'b0;
    end else begin
      at_valid_s3 <= at_valid_s2;
    end
  end

  always @(posedge clk) begin
    if (at_valid_s2) begin
      at_aop_s3 <= at_aop_s2;
      at_atype_s3 <= at_atype_s2;
      at_offset_s3 <= at_offset_s2;
      at_old_s3 <= at_old_s2;
      at_int_s3 <= at_int_s2;
      at_minmax_s3 <= at_minmax_s2;
      at_qnan_s3 <= at_qnan_s2;
      at_fnan_s3 <= at_fnan_s2;
      at_finf_s3 <= at_finf_s2;
      at_finf_sign_s3 <= at_finf_sign_s2;
      at_sign_s3 <= at_sign_s2;
      at_sub_s3 <= at_sub_s2;
      at_sum_s3 <= at_sum_s2;
      at_shl_s3 <= at_shl_s2;
      at_exp_s3 <= at_exp_norm_s2;
    end
  end

  // Normalize
  wire at_carry_s3 = at_sum_s3[SIG_W];
  wire [SIG_W-1:0] at_norm_s3 = at_carry_s3 ? {at_sum_s3[SIG_W:2], at_sum_s3[1] | at_sum_s3[0]} :
      (at_sum_s3[SIG_W-1:0] << at_shl_s3);
  wire at_hidden_s3 = at_norm_s3[SIG_W-1];
  wire at_zero_s3 = (at_norm_s3 == {SIG_W{1'b0}});

  // An exact zero is +0 when the signs differ and keeps the common sign otherwise
  wire at_rsign_s3 = at_zero_s3 ? (at_sign_s3 & !at_sub_s3) : at_sign_s3;

  // Round to nearest even at each format's last fraction bit. The increment carries into
  // the exponent, and an exponent of all ones after it is an overflow to infinity. The
  // rounding cannot wrap past that, because a sum that normalizes to the largest exponent
  // has its guard bit clear whenever its fraction is all ones.
  wire [30:0] at_f32_pre_s3 = {at_hidden_s3 ? at_exp_s3 : 8'd0, at_norm_s3[25:3]};
  wire at_f32_up_s3 = at_norm_s3[2] & ((|at_norm_s3[1:0]) | at_norm_s3[3]);
  wire [30:0] at_f32_rnd_s3 = at_f32_pre_s3 + {30'd0, at_f32_up_s3};
  wire at_f32_ovf_s3 = &at_f32_rnd_s3[30:23];

  wire [14:0] at_f16_pre_s3 = {at_hidden_s3 ? at_exp_s3[4:0] : 5'd0, at_norm_s3[25:16]};
  wire at_f16_up_s3 = at_norm_s3[15] & ((|at_norm_s3[14:0]) | at_norm_s3[16]);
  wire [14:0] at_f16_rnd_s3 = at_f16_pre_s3 + {14'd0, at_f16_up_s3};
  wire at_f16_ovf_s3 = &at_f16_rnd_s3[14:10];

  wire [14:0] at_bf16_pre_s3 = {at_hidden_s3 ? at_exp_s3 : 8'd0, at_norm_s3[25:19]};
  wire at_bf16_up_s3 = at_norm_s3[18] & ((|at_norm_s3[17:0]) | at_norm_s3[19]);
  wire [14:0] at_bf16_rnd_s3 = at_bf16_pre_s3 + {14'd0, at_bf16_up_s3};
  wire at_bf16_ovf_s3 = &at_bf16_rnd_s3[14:7];

  // Sum, with NaN and infinity results decided in the first stage
  reg [31:0] at_fadd_s3;

  always @(*) begin
    case (at_atype_s3)
      ATYPE_F16: at_fadd_s3 = {16'd0, at_rsign_s3, at_f16_ovf_s3 ? F16_INF : at_f16_rnd_s3};
      ATYPE_BF16: at_fadd_s3 = {16'd0, at_rsign_s3, at_bf16_ovf_s3 ? BF16_INF : at_bf16_rnd_s3};
      default: at_fadd_s3 = {at_rsign_s3, at_f32_ovf_s3 ? F32_INF : at_f32_rnd_s3};
    endcase
    if (at_fnan_s3) begin
      at_fadd_s3 = at_qnan_s3;
    end else if (at_finf_s3) begin
      case (at_atype_s3)
        ATYPE_F16: at_fadd_s3 = {16'd0, at_finf_sign_s3, F16_INF};
        ATYPE_BF16: at_fadd_s3 = {16'd0, at_finf_sign_s3, BF16_INF};
        default: at_fadd_s3 = {at_finf_sign_s3, F32_INF};
      endcase
    end
  end

  // New value into its lanes of the old word
  reg [63:0] at_value_s3;
  reg [ 7:0] at_lanes_s3;

  always @(*) begin
    case (at_aop_s3)
      AOP_FADD: at_value_s3 = {32'd0, at_fadd_s3};
      AOP_FMIN, AOP_FMAX: at_value_s3 = {32'd0, at_minmax_s3};
      default: at_value_s3 = at_int_s3;
    endcase
    case (at_atype_s3)
      ATYPE_I64: at_lanes_s3 = 8'hff;
      ATYPE_I32, ATYPE_F32: at_lanes_s3 = 8'h0f;
      default: at_lanes_s3 = 8'h03;
    endcase
  end

  wire [63:0] at_placed_s3 = at_value_s3 << {at_offset_s3, 3'b000};
  wire [ 7:0] at_byte_en_s3 = at_lanes_s3 << at_offset_s3;
  reg  [63:0] at_word_s3;

  always @(*) begin
    for (i = 0; i < 8; i = i + 1) begin
      at_word_s3[8*i+:8] = at_byte_en_s3[i] ? at_placed_s3[8*i+:8] : at_old_s3[8*i+:8];
    end
  end

  // Output register
  reg at_valid_s4;
  reg [63:0] at_word_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      at_valid_s4 <= 1'b0;
    end else begin
      at_valid_s4 <= at_valid_s3;
    end
  end

  always @(posedge clk) begin
    if (at_valid_s3) begin
      at_word_s4 <= at_word_s3;
    end
  end

  assign out_valid = at_valid_s4;
  assign out_word  = at_word_s4;

endmodule
