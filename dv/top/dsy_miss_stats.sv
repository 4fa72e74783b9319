// Miss-path statistics, bound into the slice; a test calls clear() and report()
module dsy_miss_stats #(
    parameter int NUM_MSHRS = 128,
    parameter int MSHR_W = 7
) (
    input logic clk,
    input logic rst_n,
    input logic iss_valid,
    input logic cmt_valid,
    input logic cmt_done,
    input logic [3:0] cmt_reason,
    input logic ma_valid,
    input logic ma_new,
    input logic [MSHR_W-1:0] ma_idx,
    input logic [1:0] ma_fetch,
    input logic ma_rd_valid,
    input logic rd_valid,
    input logic rd_ready,
    input logic [7:0] rd_id,
    input logic mr_valid,
    input logic mr_ready,
    input logic [7:0] mr_id,
    input logic mop_valid,
    input logic mop_ready,
    input logic mop_kind,
    input logic [MSHR_W-1:0] mop_tag,
    input logic mop_half,
    input logic ms_rsp_valid,
    input logic ev_ms_fill_valid,
    input logic [MSHR_W-1:0] ev_ms_fill_idx,
    input logic ev_ms_fill_half,
    input logic ev_ms_free_valid,
    input logic [MSHR_W-1:0] ev_ms_free_idx,
    input logic m_arvalid,
    input logic m_arready,
    input logic m_rvalid,
    input logic m_rready
);
  localparam int NUM_HALVES = 2 * NUM_MSHRS;

  longint now;
  longint cycles;
  longint issues;
  longint sendbacks[8];
  longint allocs;
  longint merges;
  longint frees;
  longint occupancy_sum;
  longint in_flight_sum;
  int occupancy;
  int in_flight;
  int in_flight_max;
  longint r_beats;
  longint ar_stall;
  longint r_stall;
  longint fill_stall;
  longint answers;

  // Phase sums: allocation to read address, memory latency, beat to fill taken,
  // fill taken to half closed, last close to free, and allocation to free
  longint t_alloc_ar;
  longint n_alloc_ar;
  longint t_mem;
  longint n_mem;
  longint t_fill;
  longint n_fill;
  longint t_close;
  longint n_close;
  longint t_free;
  longint n_free;
  longint t_life;
  longint n_life;
  longint mem_max;

  longint alloc_at[NUM_MSHRS];
  bit ar_seen[NUM_MSHRS];
  longint close_at[NUM_MSHRS];
  longint ar_at[NUM_HALVES];
  longint beat_at[NUM_HALVES];
  longint fill_at[NUM_HALVES];

  function automatic void clear();
    cycles = 0;
    issues = 0;
    foreach (sendbacks[i]) sendbacks[i] = 0;
    allocs = 0;
    merges = 0;
    frees = 0;
    occupancy_sum = 0;
    in_flight_sum = 0;
    in_flight_max = in_flight;
    r_beats = 0;
    ar_stall = 0;
    r_stall = 0;
    fill_stall = 0;
    answers = 0;
    t_alloc_ar = 0;
    n_alloc_ar = 0;
    t_mem = 0;
    n_mem = 0;
    t_fill = 0;
    n_fill = 0;
    t_close = 0;
    n_close = 0;
    t_free = 0;
    n_free = 0;
    t_life = 0;
    n_life = 0;
    mem_max = 0;
  endfunction

  function automatic real mean(longint sum, longint n);
    return (n == 0) ? 0.0 : real'(sum) / real'(n);
  endfunction

  function automatic void report();
    string names[8] = '{"none", "mshr", "recall", "wb", "hseq", "mshr_res", "wbb_res", "way"};
    $display("miss stats over %0d cycles", cycles);
    $display("  R beats per cycle           %0.3f", mean(r_beats, cycles));
    $display("  tag issues per cycle        %0.3f", mean(issues, cycles));
    $display("  MSHR allocations, merges    %0d, %0d", allocs, merges);
    $display("  MSHRs held, mean            %0.1f", mean(occupancy_sum, cycles));
    $display("  memory reads in flight      %0.1f mean, %0d max", mean(in_flight_sum, cycles),
             in_flight_max);
    $display("  MSHR life, mean             %0.1f cycles", mean(t_life, n_life));
    $display("    allocation to AR          %0.1f", mean(t_alloc_ar, n_alloc_ar));
    $display("    AR to R beat              %0.1f (max %0d)", mean(t_mem, n_mem), mem_max);
    $display("    R beat to fill taken      %0.1f", mean(t_fill, n_fill));
    $display("    fill taken to half closed %0.1f", mean(t_close, n_close));
    $display("    last close to free        %0.1f", mean(t_free, n_free));
    $display("  stall cycles: AR %0d, R %0d, fill %0d", ar_stall, r_stall, fill_stall);
    $display("  MSHR answers                %0d", answers);
    for (int i = 0; i < 8; i++)
    if (sendbacks[i] != 0) $display("  send-backs %-10s       %0d", names[i], sendbacks[i]);
  endfunction

  int entry;
  longint lat;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occupancy = 0;
      in_flight = 0;
      now = 0;
      clear();
    end else begin
      now++;
      cycles++;
      occupancy_sum += occupancy;
      in_flight_sum += in_flight;
      if (iss_valid) issues++;
      if (cmt_valid && !cmt_done) sendbacks[cmt_reason]++;
      if (m_rvalid && m_rready) r_beats++;
      if (m_arvalid && !m_arready) ar_stall++;
      if (mr_valid && !mr_ready) r_stall++;
      if (mop_valid && !mop_ready && mop_kind == 1'b0) fill_stall++;
      if (ms_rsp_valid) answers++;

      if (ma_valid && ma_new) begin
        allocs++;
        occupancy++;
        alloc_at[ma_idx] = now;
        ar_seen[ma_idx] = 1'b0;
      end else if (ma_valid && (ma_rd_valid || ma_fetch != 0)) begin
        merges++;
      end

      if (rd_valid && rd_ready) begin
        entry = int'(rd_id[MSHR_W:1]);
        in_flight++;
        if (in_flight > in_flight_max) in_flight_max = in_flight;
        ar_at[rd_id[MSHR_W:0]] = now;
        if (!ar_seen[entry]) begin
          ar_seen[entry] = 1'b1;
          t_alloc_ar += now - alloc_at[entry];
          n_alloc_ar++;
        end
      end

      if (mr_valid && mr_ready) begin
        lat = now - ar_at[mr_id[MSHR_W:0]];
        in_flight--;
        beat_at[mr_id[MSHR_W:0]] = now;
        t_mem += lat;
        n_mem++;
        if (lat > mem_max) mem_max = lat;
      end

      if (mop_valid && mop_ready && mop_kind == 1'b0) begin
        fill_at[{mop_tag, mop_half}] = now;
        t_fill += now - beat_at[{mop_tag, mop_half}];
        n_fill++;
      end

      if (ev_ms_fill_valid) begin
        close_at[ev_ms_fill_idx] = now;
        t_close += now - fill_at[{ev_ms_fill_idx, ev_ms_fill_half}];
        n_close++;
      end

      if (ev_ms_free_valid) begin
        frees++;
        occupancy--;
        t_life += now - alloc_at[ev_ms_free_idx];
        n_life++;
        t_free += now - close_at[ev_ms_free_idx];
        n_free++;
      end
    end
  end

endmodule

bind dsy_l2_slice dsy_miss_stats #(
    .NUM_MSHRS(NUM_MSHRS),
    .MSHR_W(MSHR_W)
) u_miss_stats (
    .clk(clk),
    .rst_n(rst_sync_n),
    .iss_valid(iss_valid),
    .cmt_valid(cmt_valid),
    .cmt_done(cmt_done),
    .cmt_reason(cmt_reason),
    .ma_valid(ma_valid),
    .ma_new(ma_new),
    .ma_idx(ma_idx),
    .ma_fetch(ma_fetch),
    .ma_rd_valid(ma_rd_valid),
    .rd_valid(rd_valid),
    .rd_ready(rd_ready),
    .rd_id(rd_id),
    .mr_valid(mr_valid),
    .mr_ready(mr_ready),
    .mr_id(mr_id),
    .mop_valid(mop_valid),
    .mop_ready(mop_ready),
    .mop_kind(mop_kind),
    .mop_tag(mop_tag),
    .mop_half(mop_half),
    .ms_rsp_valid(ms_rsp_valid),
    .ev_ms_fill_valid(ev_ms_fill_valid),
    .ev_ms_fill_idx(ev_ms_fill_idx),
    .ev_ms_fill_half(ev_ms_fill_half),
    .ev_ms_free_valid(ev_ms_free_valid),
    .ev_ms_free_idx(ev_ms_free_idx),
    .m_arvalid(m_arvalid),
    .m_arready(m_arready),
    .m_rvalid(m_rvalid),
    .m_rready(m_rready)
);
