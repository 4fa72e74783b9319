// MSHR fills and reads waiting for their banks. Entries are kept in arrival order, each
// bank is offered the oldest sector meant for it and takes it in a cycle its queue
// leaves free, and the merged half goes back on mrs_* in arrival order once both sectors
// are done. A head entry that has waited FILL_WAIT cycles closes its banks to the commit stage.
module dsy_data_mop (
    clk,
    rst_n,
    live,
    mop_valid,
    mop_ready,
    mop_kind,
    mop_tag,
    mop_set,
    mop_way,
    mop_line,
    mop_half,
    mop_data,
    mop_poison,
    mop_keep,
    cand_valid,
    cand_idx,
    cand_read,
    cand_row,
    cand_line,
    cand_data,
    cand_keep,
    cand_poison,
    take,
    block,
    wr_valid,
    wr_idx,
    wr_data,
    wr_poison,
    mrs_valid,
    mrs_tag,
    mrs_half,
    mrs_data,
    mrs_poison
);

  parameter CAPACITY_KIB = 1024;
  parameter NUM_WAYS = 16;
  parameter NUM_PORTS = 8;
  parameter NUM_MSHRS = 128;
  parameter SLOTS = 6;
  parameter MOP_W = 3;
  parameter FILL_WAIT = 16;

  `include "dsy_params.vh"
  `include "dsy_defs.vh"

  localparam CNT_W = $clog2(SLOTS + 1);
  localparam AGE_W = $clog2(FILL_WAIT + 1);

  // Clock and reset
  input clk;
  input rst_n;
  input live;

  // MSHR operations
  input mop_valid;
  output mop_ready;
  input mop_kind;
  input [MSHR_W-1:0] mop_tag;
  input [SET_W-1:0] mop_set;
  input [WAY_W-1:0] mop_way;
  input [LINE_W-1:0] mop_line;
  input mop_half;
  input [HALF_W-1:0] mop_data;
  input [POISON_W-1:0] mop_poison;
  input [64-1:0] mop_keep;

  // Per-bank offer
  output [NUM_BANKS-1:0] cand_valid;
  output [NUM_BANKS*MOP_W-1:0] cand_idx;
  output [NUM_BANKS-1:0] cand_read;
  output [NUM_BANKS*BANK_ROW_W-1:0] cand_row;
  output [NUM_BANKS*LINE_W-1:0] cand_line;
  output [NUM_BANKS*SECTOR_W-1:0] cand_data;
  output [NUM_BANKS*SECTOR_BYTES-1:0] cand_keep;
  output [NUM_BANKS*4-1:0] cand_poison;
  input [NUM_BANKS-1:0] take;
  output [NUM_BANKS-1:0] block;

  // Per-bank results
  input [NUM_BANKS-1:0] wr_valid;
  input [NUM_BANKS*MOP_W-1:0] wr_idx;
  input [NUM_BANKS*SECTOR_W-1:0] wr_data;
  input [NUM_BANKS*4-1:0] wr_poison;

  // Merged half
  output mrs_valid;
  output [MSHR_W-1:0] mrs_tag;
  output mrs_half;
  output [HALF_W-1:0] mrs_data;
  output [POISON_W-1:0] mrs_poison;

  integer b;
  genvar gb;

  reg [SLOTS-1:0] ent_valid_q;
  reg [SLOTS-1:0] ent_read_q;
  reg [SLOTS-1:0] ent_half_q;
  reg [SLOTS-1:0] ent_x_q;
  reg [2*SLOTS-1:0] ent_issued_q;
  reg [2*SLOTS-1:0] ent_done_q;
  reg [MSHR_W-1:0] ent_tag_q[0:SLOTS-1];
  reg [BANK_ROW_W-1:0] ent_row_q[0:SLOTS-1];
  reg [LINE_W-1:0] ent_line_q[0:SLOTS-1];
  reg [HALF_W-1:0] ent_data_q[0:SLOTS-1];
  reg [64-1:0] ent_keep_q[0:SLOTS-1];
  reg [POISON_W-1:0] ent_poison_q[0:SLOTS-1];
  reg [MOP_W-1:0] head_q;
  reg [MOP_W-1:0] tail_q;
  reg [CNT_W-1:0] count_q;
  reg [AGE_W-1:0] age_q;

  wire accept;
  wire pop;
  wire head_issued;
  wire aged;

  assign mop_ready = live && (count_q != SLOTS[CNT_W-1:0]);
  assign accept = mop_valid && mop_ready;
  assign pop = ent_valid_q[head_q] && (&ent_done_q[2*head_q+:2]);
  assign head_issued = &ent_issued_q[2*head_q+:2];
  assign aged = (age_q == FILL_WAIT[AGE_W-1:0]);

  // Pointers, count and head age
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q  <= {MOP_W{1'b0}};
      tail_q  <= {MOP_W{1'b0}};
      count_q <= {CNT_W{1'b0}};
      age_q   <= {AGE_W{1'b0}};
    end else begin
      if (accept) begin
        tail_q <= (tail_q == SLOTS[MOP_W-1:0] - 1'b1) ? {MOP_W{1'b0}} : tail_q + 1'b1;
      end
      if (pop) begin
        head_q <= (head_q == SLOTS[MOP_W-1:0] - 1'b1) ? {MOP_W{1'b0}} : head_q + 1'b1;
      end
      count_q <= count_q + {{(CNT_W - 1) {1'b0}}, accept} - {{(CNT_W - 1) {1'b0}}, pop};
      if (pop || !ent_valid_q[head_q] || head_issued) begin
        age_q <= {AGE_W{1'b0}};
      end else if (!aged) begin
        age_q <= age_q + 1'b1;
      end
    end
  end

  // Entry state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_valid_q  <= {SLOTS{1'b0}};
      ent_issued_q <= {2 * SLOTS{1'b0}};
      ent_done_q   <= {2 * SLOTS{1'b0}};
    end else begin
      if (pop) begin
        ent_valid_q[head_q] <= 1'b0;
      end
      for (b = 0; b < NUM_BANKS; b = b + 1) begin
        if (take[b]) begin
          ent_issued_q[2*cand_idx[MOP_W*b+:MOP_W]+((b>>1)&1)] <= 1'b1;
        end
        if (wr_valid[b]) begin
          ent_done_q[2*wr_idx[MOP_W*b+:MOP_W]+((b>>1)&1)] <= 1'b1;
        end
      end
      if (accept) begin
        ent_valid_q[tail_q] <= 1'b1;
        ent_issued_q[2*tail_q+:2] <= 2'b00;
        ent_done_q[2*tail_q+:2] <= 2'b00;
      end
    end
  end

  // Payload; each sector's merged data replaces the fill data
  always @(posedge clk) begin
    if (accept) begin
      ent_read_q[tail_q] <= (mop_kind == MOP_READ);
      ent_half_q[tail_q] <= mop_half;
      ent_x_q[tail_q] <= mop_way[0] ^ mop_set[0];
      ent_tag_q[tail_q] <= mop_tag;
      ent_row_q[tail_q] <= {mop_set, mop_way[WAY_W-1:1]};
      ent_line_q[tail_q] <= mop_line;
      ent_data_q[tail_q] <= mop_data;
      ent_keep_q[tail_q] <= mop_keep;
      ent_poison_q[tail_q] <= mop_poison;
    end
    for (b = 0; b < NUM_BANKS; b = b + 1) begin
      if (wr_valid[b]) begin
        ent_data_q[wr_idx[MOP_W*b+:MOP_W]][SECTOR_W*(b[1])+:SECTOR_W] <= wr_data[SECTOR_W*b+:SECTOR_W];
        ent_poison_q[wr_idx[MOP_W*b+:MOP_W]][4*(((b>>1)&1))+:4] <= wr_poison[4*b+:4];
      end
    end
  end

  // The two oldest sectors for each bank, registered to keep the scan off the bank's
  // issue path. The registered scan does not see a take of its own cycle, so after a
  // take the bank is offered the second sector, which keeps a bank that takes MSHR
  // work every cycle busy.
  reg [NUM_BANKS-1:0] cand_valid_q;
  reg [NUM_BANKS*MOP_W-1:0] cand_idx_q;
  reg [NUM_BANKS-1:0] cand2_valid_q;
  reg [NUM_BANKS*MOP_W-1:0] cand2_idx_q;
  reg [NUM_BANKS-1:0] take_q;

  generate
    for (gb = 0; gb < NUM_BANKS; gb = gb + 1) begin : gen_bank
      localparam [BANK_W-1:0] BANK = gb;
      localparam PART = BANK[1];
      reg found;
      reg found2;
      reg [MOP_W-1:0] pick;
      reg [MOP_W-1:0] pick2;
      reg [MOP_W-1:0] slot;
      wire [MOP_W-1:0] idx;

      always @(*) begin : scan
        integer k;
        found  = 1'b0;
        found2 = 1'b0;
        pick   = head_q;
        pick2  = head_q;
        slot   = head_q;
        for (k = 0; k < SLOTS; k = k + 1) begin
          if (ent_valid_q[slot] && (ent_half_q[slot] == BANK[2]) && (ent_x_q[slot] == BANK[0]) &&
              !ent_issued_q[2*slot+PART]) begin
            if (!found) begin
              found = 1'b1;
              pick  = slot;
            end else if (!found2) begin
              found2 = 1'b1;
              pick2  = slot;
            end
          end
          slot = (slot == SLOTS[MOP_W-1:0] - 1'b1) ? {MOP_W{1'b0}} : slot + 1'b1;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cand_valid_q[gb] <= 1'b0;
          cand_idx_q[MOP_W*gb+:MOP_W] <= {MOP_W{1'b0}};
          cand2_valid_q[gb] <= 1'b0;
          cand2_idx_q[MOP_W*gb+:MOP_W] <= {MOP_W{1'b0}};
          take_q[gb] <= 1'b0;
        end else begin
          cand_valid_q[gb] <= found;
          cand_idx_q[MOP_W*gb+:MOP_W] <= pick;
          cand2_valid_q[gb] <= found2;
          cand2_idx_q[MOP_W*gb+:MOP_W] <= pick2;
          take_q[gb] <= take[gb];
        end
      end

      assign idx = take_q[gb] ? cand2_idx_q[MOP_W*gb+:MOP_W] : cand_idx_q[MOP_W*gb+:MOP_W];
      assign cand_valid[gb] = take_q[gb] ? cand2_valid_q[gb] : cand_valid_q[gb];
      assign cand_idx[MOP_W*gb+:MOP_W] = idx;
      assign cand_read[gb] = ent_read_q[idx];
      assign cand_row[BANK_ROW_W*gb+:BANK_ROW_W] = ent_row_q[idx];
      assign cand_line[LINE_W*gb+:LINE_W] = ent_line_q[idx];
      assign cand_data[SECTOR_W*gb+:SECTOR_W] = ent_data_q[idx][SECTOR_W*PART+:SECTOR_W];
      assign cand_keep[SECTOR_BYTES*gb+:SECTOR_BYTES] = ent_keep_q[idx][SECTOR_BYTES*PART+:SECTOR_BYTES];
      assign cand_poison[4*gb+:4] = ent_poison_q[idx][4*PART+:4];
      assign block[gb] = aged && ent_valid_q[head_q] && (ent_half_q[head_q] == BANK[2]) &&
          (ent_x_q[head_q] == BANK[0]) && !ent_issued_q[2*head_q+PART];
    end
  endgenerate

  assign mrs_valid = pop;
  assign mrs_tag = ent_tag_q[head_q];
  assign mrs_half = ent_half_q[head_q];
  assign mrs_data = ent_data_q[head_q];
  assign mrs_poison = ent_poison_q[head_q];

endmodule
