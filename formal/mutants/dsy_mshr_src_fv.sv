// Sources held by the MSHR file, checked in each copy of the M11 miter
module dsy_mshr_src_fv #(
    parameter NUM_HALVES = 64,
    parameter LIST_SLOTS = 4,
    parameter SRC_W = 4,
    parameter RID_W = 7,
    parameter NUM_SRCS = 11
) (
    input clk,
    input [NUM_HALVES*LIST_SLOTS-1:0] half_occ,
    input [NUM_HALVES-1:0] half_wait,
    input [NUM_HALVES*SRC_W-1:0] half_dsrc,
    input out_valid,
    input out_reader,
    input [SRC_W-1:0] out_src
);

  genvar gw;
  genvar gh;

  // Occupied list slots. The list RAM is an unpacked array, so its words are
  // read by name rather than through a port.
  for (gw = 0; gw < NUM_HALVES * LIST_SLOTS; gw = gw + 1) begin : g_word
    always @* begin
      if (half_occ[gw]) begin
        assert (u_answer.u_list.mem[gw][RID_W+:SRC_W] < NUM_SRCS);
      end
    end
  end

  // Read just taken from the list
  always @* begin
    if (out_valid && out_reader) begin
      assert (out_src < NUM_SRCS);
    end
  end

  // Deferred halves
  for (gh = 0; gh < NUM_HALVES; gh = gh + 1) begin : g_half
    always @* begin
      if (half_wait[gh]) begin
        assert (half_dsrc[gh*SRC_W+:SRC_W] < NUM_SRCS);
      end
    end
  end

endmodule

bind dsy_mshr dsy_mshr_src_fv #(
    .NUM_HALVES(2 * NUM_MSHRS),
    .LIST_SLOTS(LIST_SLOTS),
    .SRC_W(SRC_W),
    .RID_W(RID_W),
    .NUM_SRCS(NUM_SRCS)
) u_src_fv (
    .clk(clk),
    .half_occ(half_occ_q),
    .half_wait(half_wait_q),
    .half_dsrc(half_dsrc_q),
    .out_valid(u_answer.out_valid_q),
    .out_reader(u_answer.out_reader_q),
    .out_src(u_answer.out_src)
);
