// Lines held by completion and maintenance operations, from capture to commit, and the
// set that the maintenance engine holds while one of its set steps cannot finish
module dsy_hnq_xt (
    clk,
    rst_n,
    cfg_mnt_interval,
    aux_valid,
    aux_line,
    mnt_valid,
    mnt_line,
    hold_valid,
    hold_set,
    ah_valid,
    ah_set,
    ah_busy,
    adm_line,
    slot_aux,
    slot_mnt,
    aux_go,
    mnt_go,
    cm_xop,
    line_busy,
    cap_go,
    cap_line,
    cap_oh,
    cap_hold,
    free_oh,
    adm_blk,
    aux_elig,
    mnt_elig,
    aux_slot,
    mnt_slot
);

  parameter CAPACITY_KIB = 1024;
  parameter NUM_WAYS = 16;
  parameter NUM_PORTS = 8;
  parameter NUM_MSHRS = 128;

  `include "dsy_params.vh"
  `include "dsy_defs.vh"

  parameter XT_SLOTS = 8;
  parameter XT_W = 3;

  // Clock and reset
  input clk;
  input rst_n;

  // Configuration
  input [MNT_INTERVAL_W-1:0] cfg_mnt_interval;

  // Requests and admission
  input aux_valid;
  input [LINE_W-1:0] aux_line;
  input mnt_valid;
  input [LINE_W-1:0] mnt_line;
  input [LINE_W-1:0] adm_line;

  // Set held by the maintenance engine
  input hold_valid;
  input [SET_W-1:0] hold_set;

  // Set held for an allocation in the queue, and whether a step of it is in flight
  input ah_valid;
  input [SET_W-1:0] ah_set;
  output ah_busy;

  // Issue slot owner and issue
  input slot_aux;
  input slot_mnt;
  input aux_go;
  input mnt_go;

  // Commit of a completion or maintenance operation, as the queue applies it
  input cm_xop;

  // Slots whose line has a queue entry in flight
  input [XT_SLOTS-1:0] line_busy;

  // Capture of a new operation
  output cap_go;
  output [LINE_W-1:0] cap_line;
  output [XT_SLOTS-1:0] cap_oh;
  output cap_hold;

  // Slot freed this cycle
  output [XT_SLOTS-1:0] free_oh;

  // Slots that block the chunk admitted this cycle
  output [XT_SLOTS-1:0] adm_blk;

  // Pending operations that may take the next issue slot
  output aux_elig;
  output mnt_elig;
  output [XT_W-1:0] aux_slot;
  output [XT_W-1:0] mnt_slot;

  genvar gs;

  reg [XT_SLOTS-1:0] xt_vld_q;
  reg [XT_SLOTS-1:0] xt_iss_q;
  reg [XT_SLOTS-1:0] xt_hold_q;
  reg [XT_SLOTS-1:0] xt_mnt_q;
  reg [LINE_W-1:0] xt_line_q[0:XT_SLOTS-1];
  reg [XT_SLOTS-1:0] xt_dep_q[0:XT_SLOTS-1];
  reg xt_aux_pend_q;
  reg [XT_W-1:0] xt_aux_slot_q;
  reg xt_mnt_pend_q;
  reg [XT_W-1:0] xt_mnt_slot_q;
  reg [MNT_INTERVAL_W-1:0] xt_mnt_wait_q;

  // Slots commit in issue order, so a FIFO of slot numbers says which one finished
  wire xt_push = aux_go || mnt_go;
  wire [XT_W-1:0] xt_push_slot = aux_go ? xt_aux_slot_q : xt_mnt_slot_q;
  wire [XT_W-1:0] xt_pop_slot;

  /* verilator lint_off UNUSEDSIGNAL */
  // FIFO status is only looked at by the bound checker
  wire xt_fifo_empty;
  wire xt_fifo_full;
  wire [XT_W:0] xt_fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  dsy_fifo #(
      .DEPTH(XT_SLOTS),
      .WIDTH(XT_W)
  ) u_order (
      .clk(clk),
      .rst_n(rst_n),
      .push(xt_push),
      .push_data(xt_push_slot),
      .pop(cm_xop),
      .pop_data(xt_pop_slot),
      .empty(xt_fifo_empty),
      .full(xt_fifo_full),
      .count(xt_fifo_count)
  );

  // The hold slot is never issued and is freed as soon as the engine drops the hold
  generate
    for (gs = 0; gs < XT_SLOTS; gs = gs + 1) begin : g_free
      assign free_oh[gs] = (cm_xop && (xt_pop_slot == gs)) || (xt_hold_q[gs] && !hold_valid);
    end
  endgenerate

  // Lowest idle slot
  wire [XT_SLOTS-1:0] xt_idle_oh = ~xt_vld_q & ~(~xt_vld_q - 1'b1);
  reg [XT_W-1:0] xt_cap_slot;
  always @(*) begin : idle_enc
    integer j;
    xt_cap_slot = {XT_W{1'b0}};
    for (j = 0; j < XT_SLOTS; j = j + 1) begin
      if (xt_idle_oh[j]) begin
        xt_cap_slot = xt_cap_slot | j[XT_W-1:0];
      end
    end
  end

  // One capture per cycle: completions first, then the set hold, then maintenance once its
  // interval is over. A step waits while a hold is still to be captured, so that it
  // cannot issue ahead of the hold.
  wire xt_has_idle = |xt_idle_oh;
  wire xt_hold_any = |xt_hold_q;
  wire xt_mnt_open = (xt_mnt_wait_q == {MNT_INTERVAL_W{1'b0}});
  wire xt_cap_aux = aux_valid && !xt_aux_pend_q && xt_has_idle;
  wire xt_cap_hold = !xt_cap_aux && hold_valid && !xt_hold_any && xt_has_idle;
  wire xt_cap_mnt = !xt_cap_aux && !(hold_valid && !xt_hold_any) && mnt_valid &&
      !xt_mnt_pend_q && xt_has_idle && xt_mnt_open;
  assign cap_go = xt_cap_aux || xt_cap_hold || xt_cap_mnt;
  assign cap_line = xt_cap_aux ? aux_line :
      xt_cap_hold ? {{(LINE_W - SET_W) {1'b0}}, hold_set} : mnt_line;
  assign cap_oh = cap_go ? xt_idle_oh : {XT_SLOTS{1'b0}};
  assign cap_hold = xt_cap_hold;

  // Same-line slots, ignoring the one freed this cycle. The hold slot matches every line
  // of its set, and no operation waits for it.
  reg [XT_SLOTS-1:0] xt_cap_dep;
  reg [XT_SLOTS-1:0] xt_adm_blk;
  always @(*) begin : line_cmp
    integer j;
    reg set_eq;
    reg tag_eq;
    for (j = 0; j < XT_SLOTS; j = j + 1) begin
      set_eq = xt_line_q[j][SET_W-1:0] == adm_line[SET_W-1:0];
      tag_eq = xt_line_q[j][LINE_W-1:SET_W] == adm_line[LINE_W-1:SET_W];
      xt_cap_dep[j] = xt_vld_q[j] && !xt_hold_q[j] && !free_oh[j] && (xt_line_q[j] == cap_line);
      xt_adm_blk[j] = xt_vld_q[j] && !free_oh[j] && set_eq && (tag_eq || xt_hold_q[j]);
    end
    set_eq = cap_line[SET_W-1:0] == adm_line[SET_W-1:0];
    tag_eq = cap_line[LINE_W-1:SET_W] == adm_line[LINE_W-1:SET_W];
    if (cap_go && set_eq && (tag_eq || xt_cap_hold)) begin
      xt_adm_blk = xt_adm_blk | cap_oh;
    end
  end
  assign adm_blk = xt_adm_blk;

  // Queue operations of the held set still between issue and commit
  wire xt_hold_busy = |(line_busy & xt_hold_q);

  // Steps of the set held for an allocation wait, and those issued keep the holder waiting.
  // Completions pass the hold, so that a write-back channel half keeps its reservation
  // bound, and the holder does not wait for them either.
  wire [XT_SLOTS-1:0] xt_ah_match;
  generate
    for (gs = 0; gs < XT_SLOTS; gs = gs + 1) begin : g_ah
      assign xt_ah_match[gs] = ah_valid && xt_mnt_q[gs] && (xt_line_q[gs][SET_W-1:0] == ah_set);
    end
  endgenerate
  assign ah_busy = |(xt_ah_match & xt_vld_q & xt_iss_q);

  // A slot may issue once no queue entry of its line is in flight and every older
  // slot of its line has committed
  wire [XT_SLOTS-1:0] xt_elig;
  generate
    for (gs = 0; gs < XT_SLOTS; gs = gs + 1) begin : g_elig
      assign xt_elig[gs] = xt_vld_q[gs] && !xt_iss_q[gs] && !line_busy[gs] &&
          !(|(xt_dep_q[gs] & xt_vld_q)) && !xt_ah_match[gs];
    end
  endgenerate

  // A pending op that owns the current slot is being issued, so it cannot claim the next
  assign aux_elig = xt_aux_pend_q && aux_valid && xt_elig[xt_aux_slot_q] && !slot_aux;
  assign mnt_elig = xt_mnt_pend_q && mnt_valid && xt_elig[xt_mnt_slot_q] && !slot_mnt &&
      xt_mnt_open && !xt_hold_busy;
  assign aux_slot = xt_aux_slot_q;
  assign mnt_slot = xt_mnt_slot_q;

  always @(posedge clk or negedge rst_n) begin : slot_seq
    integer j;
    if (!rst_n) begin
      xt_vld_q <= {XT_SLOTS{1'b0}};
      xt_iss_q <= {XT_SLOTS{1'b0}};
      xt_hold_q <= {XT_SLOTS{1'b0}};
      xt_mnt_q <= {XT_SLOTS{1'b0}};
      xt_aux_pend_q <= 1'b0;
      xt_aux_slot_q <= {XT_W{1'b0}};
      xt_mnt_pend_q <= 1'b0;
      xt_mnt_slot_q <= {XT_W{1'b0}};
      xt_mnt_wait_q <= {MNT_INTERVAL_W{1'b0}};
      for (j = 0; j < XT_SLOTS; j = j + 1) begin
        xt_dep_q[j] <= {XT_SLOTS{1'b0}};
      end
    end else begin
      for (j = 0; j < XT_SLOTS; j = j + 1) begin
        if (cap_oh[j]) begin
          xt_vld_q[j]  <= 1'b1;
          xt_iss_q[j]  <= 1'b0;
          xt_hold_q[j] <= xt_cap_hold;
          xt_mnt_q[j]  <= xt_cap_mnt;
          xt_dep_q[j]  <= xt_cap_dep;
        end else begin
          if (free_oh[j]) begin
            xt_vld_q[j]  <= 1'b0;
            xt_hold_q[j] <= 1'b0;
            xt_mnt_q[j]  <= 1'b0;
          end
          if (xt_push && (xt_push_slot == j[XT_W-1:0])) begin
            xt_iss_q[j] <= 1'b1;
          end
          xt_dep_q[j] <= xt_dep_q[j] & ~free_oh;
        end
      end

      if (xt_cap_aux) begin
        xt_aux_pend_q <= 1'b1;
        xt_aux_slot_q <= xt_cap_slot;
      end else if (aux_go) begin
        xt_aux_pend_q <= 1'b0;
      end
      if (xt_cap_mnt) begin
        xt_mnt_pend_q <= 1'b1;
        xt_mnt_slot_q <= xt_cap_slot;
      end else if (mnt_go) begin
        xt_mnt_pend_q <= 1'b0;
      end

      if (mnt_go && (cfg_mnt_interval > 1)) begin
        xt_mnt_wait_q <= cfg_mnt_interval - 1'b1;
      end else if (!xt_mnt_open) begin
        xt_mnt_wait_q <= xt_mnt_wait_q - 1'b1;
      end
    end
  end

  always @(posedge clk) begin : line_seq
    integer j;
    for (j = 0; j < XT_SLOTS; j = j + 1) begin
      if (cap_oh[j]) begin
        xt_line_q[j] <= cap_line;
      end
    end
  end

endmodule
