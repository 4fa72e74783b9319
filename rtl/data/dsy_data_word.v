// Check, correct and modify one word in the bank's correction stage
module dsy_data_word (
    raw_data,
    syndrome,
    check_en,
    fwd_hit,
    fwd_data,
    fwd_poison,
    new_data,
    new_poison,
    byte_mask,
    data_out,
    check_out,
    poison,
    err_single,
    err_uncorr
);

  // Syndrome of every stored poison codeword
  parameter [7:0] POISON_CHECK = 8'h7f;

  input [63:0] raw_data;
  input [7:0] syndrome;
  input check_en;
  input fwd_hit;
  input [63:0] fwd_data;
  input fwd_poison;
  input [63:0] new_data;
  input new_poison;
  input [7:0] byte_mask;
  output [63:0] data_out;
  output [7:0] check_out;
  output poison;
  output err_single;
  output err_uncorr;

  wire [63:0] corrected;
  wire dec_single;
  wire dec_uncorr;
  wire [63:0] old_data;
  wire old_poison;
  wire [7:0] check_clean;

  // Decode
  dsy_secded_dec u_dec (
      .data_in(raw_data),
      .syndrome(syndrome),
      .data_out(corrected),
      .err_single(dec_single),
      .err_uncorr(dec_uncorr)
  );

  assign err_single = check_en && !fwd_hit && dec_single;
  assign err_uncorr = check_en && !fwd_hit && dec_uncorr;

  // A pending write of an older operation replaces the RAM word
  assign old_data   = fwd_hit ? fwd_data : (check_en ? corrected : raw_data);
  assign old_poison = check_en && (fwd_hit ? fwd_poison : dec_uncorr);

  // Modify
  dsy_data_modify u_modify (
      .old_data (old_data),
      .new_data (new_data),
      .byte_mask(byte_mask),
      .data_out (data_out)
  );

  // Checked words are those that keep a valid old byte, so their poison survives the merge
  assign poison = (new_poison && (byte_mask != 8'h00)) || old_poison;

  // Encode
  dsy_secded_enc u_enc (
      .data (data_out),
      .check(check_clean)
  );

  assign check_out = check_clean ^ (poison ? POISON_CHECK : 8'h00);

endmodule
