// Configuration and error-log registers on APB. Read data and the decode error are
// captured in the setup phase and returned in the access phase, and writes land at the
// end of the access phase, so configuration outputs change in the next cycle. The block
// also keeps the error log, the per-partition statistics counters and the interrupt.
module dsy_regs (
    clk,
    rst_n,
    init_done,
    apb_psel,
    apb_penable,
    apb_pwrite,
    apb_paddr,
    apb_pwdata,
    apb_prdata,
    apb_pready,
    apb_pslverr,
    irq,
    cfg_part_en,
    cfg_way_mask,
    cfg_hnq_quota,
    cfg_ms_quota,
    cfg_wb_quota,
    cfg_ing_weight,
    cfg_mem_weight,
    cfg_mnt_interval,
    cfg_mnt_base,
    cfg_mnt_lines,
    mnt_cmd_wr,
    mnt_cmd_data,
    mnt_ways_wr,
    mnt_ways_part,
    mnt_ways_data,
    mnt_cmd,
    mnt_status,
    mnt_progress,
    mnt_wb_count,
    mnt_drop_count,
    ev_mnt_done,
    ev_mnt_err,
    ev_err_valid,
    ev_err_uncorr,
    ev_err_addr,
    ev_err_syn,
    ev_req_err_cnt,
    ev_data_corr_cnt,
    ev_data_uncorr_cnt,
    st_slot_valid,
    st_slot_part,
    st_hit,
    st_miss,
    st_rbeat_valid,
    st_rbeat_part,
    st_wbeat_valid,
    st_wbeat_part,
    st_dir_grant,
    st_dir_recall,
    st_dir_evict
);

  parameter CAPACITY_KIB = 1024;
  parameter NUM_WAYS = 16;
  parameter NUM_PORTS = 8;
  parameter NUM_MSHRS = 128;
  parameter NUM_PARTS = 8;

  `include "dsy_params.vh"
  `include "dsy_defs.vh"

  localparam CNT_W = 32;
  localparam NUM_STATS = 5;
  localparam STAT_SLOTS = 0;
  localparam STAT_HITS = 1;
  localparam STAT_MISSES = 2;
  localparam STAT_RBEATS = 3;
  localparam STAT_WBEATS = 4;
  localparam ERRSRC_W = 3;
  localparam [3:0] PARTS_BUILT = NUM_PARTS[3:0];
  localparam [2:0] STATS_BUILT = NUM_STATS;

  // Register offsets
  localparam [11:0] REG_ID = 12'h000;
  localparam [11:0] REG_VERSION = 12'h004;
  localparam [11:0] REG_BUILD0 = 12'h008;
  localparam [11:0] REG_BUILD1 = 12'h00c;
  localparam [11:0] REG_BUILD2 = 12'h010;
  localparam [11:0] REG_STATUS = 12'h014;
  localparam [11:0] REG_MNT_INTERVAL = 12'h018;
  localparam [11:0] REG_IRQ_STATUS = 12'h020;
  localparam [11:0] REG_IRQ_ENABLE = 12'h024;
  localparam [11:0] REG_ERR_CTRL = 12'h030;
  localparam [11:0] REG_ERR_CORR_CNT = 12'h034;
  localparam [11:0] REG_ERR_UNCORR_CNT = 12'h038;
  localparam [11:0] REG_ERR_REQ_CNT = 12'h03c;
  localparam [11:0] REG_ERR_ADDR_LO = 12'h040;
  localparam [11:0] REG_ERR_ADDR_HI = 12'h044;
  localparam [11:0] REG_ERR_INFO = 12'h048;
  localparam [11:0] REG_STAT_CTRL = 12'h050;
  localparam [11:0] REG_MNT_CMD = 12'h060;
  localparam [11:0] REG_MNT_BASE_LO = 12'h064;
  localparam [11:0] REG_MNT_BASE_HI = 12'h068;
  localparam [11:0] REG_MNT_LINES = 12'h06c;
  localparam [11:0] REG_MNT_STATUS = 12'h070;
  localparam [11:0] REG_MNT_PROGRESS = 12'h074;
  localparam [11:0] REG_MNT_WB = 12'h078;
  localparam [11:0] REG_MNT_DROP = 12'h07c;
  localparam [11:0] REG_DIR_GRANTS = 12'h080;
  localparam [11:0] REG_DIR_RECALLS = 12'h084;
  localparam [11:0] REG_DIR_EVICTS = 12'h088;
  localparam [3:0] PAGE_PART = 4'h1;
  localparam [3:0] PAGE_STAT = 4'h2;

  // Per-partition registers: 16 bytes apart at PAGE_PART, 32 bytes apart at PAGE_STAT
  localparam [1:0] PART_CTRL = 2'd0;
  localparam [1:0] PART_WAY_MASK = 2'd1;
  localparam [1:0] PART_QUOTA = 2'd2;
  localparam [1:0] PART_WEIGHT = 2'd3;

  // Identification
  localparam [31:0] ID_VALUE = 32'h44534c32;
  localparam [31:0] VERSION_VALUE = 32'h00010000;

  // Reset values
  localparam [MNT_INTERVAL_W-1:0] MNT_INTERVAL_RESET = 16;
  localparam IRQ_W = 4;
  localparam [IRQ_W-1:0] IRQ_ENABLE_RESET = 4'b0001;
  localparam IRQ_UNCORR = 0;
  localparam IRQ_CORR = 1;
  localparam IRQ_MNT = 2;
  localparam IRQ_MNT_ERR = 3;
  localparam BASE_LO_W = 32 - 7;
  localparam BASE_HI_W = LINE_W - BASE_LO_W;
  localparam HNQ_QUOTA_EQUAL = (HNQ_ENTRIES / NUM_PARTS > 0) ? HNQ_ENTRIES / NUM_PARTS : 1;
  localparam MS_QUOTA_EQUAL = (NUM_MSHRS / NUM_PARTS > 0) ? NUM_MSHRS / NUM_PARTS : 1;
  localparam WB_QUOTA_EQUAL = (WBB_ENTRIES / NUM_PARTS > 0) ? WBB_ENTRIES / NUM_PARTS : 1;
  localparam [QUOTA_W-1:0] HNQ_QUOTA_RESET = HNQ_QUOTA_EQUAL[QUOTA_W-1:0];
  localparam [QUOTA_W-1:0] MS_QUOTA_RESET = MS_QUOTA_EQUAL[QUOTA_W-1:0];
  localparam [QUOTA_W-1:0] WB_QUOTA_RESET = WB_QUOTA_EQUAL[QUOTA_W-1:0];
  localparam [WEIGHT_W-1:0] WEIGHT_RESET = 1;

  // Clock and reset
  input clk;
  input rst_n;
  input init_done;

  // APB
  input apb_psel;
  input apb_penable;
  input apb_pwrite;
  input [12-1:0] apb_paddr;
  input [32-1:0] apb_pwdata;
  output [32-1:0] apb_prdata;
  output apb_pready;
  output apb_pslverr;
  output irq;

  // Configuration
  output [MAX_PARTS-1:0] cfg_part_en;
  output [MAX_PARTS*NUM_WAYS-1:0] cfg_way_mask;
  output [MAX_PARTS*QUOTA_W-1:0] cfg_hnq_quota;
  output [MAX_PARTS*QUOTA_W-1:0] cfg_ms_quota;
  output [MAX_PARTS*QUOTA_W-1:0] cfg_wb_quota;
  output [MAX_PARTS*WEIGHT_W-1:0] cfg_ing_weight;
  output [MAX_PARTS*WEIGHT_W-1:0] cfg_mem_weight;
  output [MNT_INTERVAL_W-1:0] cfg_mnt_interval;

  // Maintenance
  output [LINE_W-1:0] cfg_mnt_base;
  output [32-1:0] cfg_mnt_lines;
  output mnt_cmd_wr;
  output [32-1:0] mnt_cmd_data;
  output mnt_ways_wr;
  output [PART_W-1:0] mnt_ways_part;
  output [NUM_WAYS-1:0] mnt_ways_data;
  input [32-1:0] mnt_cmd;
  input [32-1:0] mnt_status;
  input [32-1:0] mnt_progress;
  input [32-1:0] mnt_wb_count;
  input [32-1:0] mnt_drop_count;
  input ev_mnt_done;
  input ev_mnt_err;

  // Error events
  input [NUM_ERR_SRCS-1:0] ev_err_valid;
  input [NUM_ERR_SRCS-1:0] ev_err_uncorr;
  input [NUM_ERR_SRCS*ADDR_W-1:0] ev_err_addr;
  input [NUM_ERR_SRCS*ERR_SYN_W-1:0] ev_err_syn;
  input [4-1:0] ev_req_err_cnt;
  input [4-1:0] ev_data_corr_cnt;
  input [4-1:0] ev_data_uncorr_cnt;

  // Statistics
  input st_slot_valid;
  input [PART_W-1:0] st_slot_part;
  input st_hit;
  input st_miss;
  input st_rbeat_valid;
  input [PART_W-1:0] st_rbeat_part;
  input st_wbeat_valid;
  input [PART_W-1:0] st_wbeat_part;
  input st_dir_grant;
  input st_dir_recall;
  input st_dir_evict;

  function [CNT_W-1:0] sat_add;
    input [CNT_W-1:0] count;
    input [3:0] step;
    reg [CNT_W:0] sum;
    begin
      sum = {1'b0, count} + {{(CNT_W - 3) {1'b0}}, step};
      sat_add = sum[CNT_W] ? {CNT_W{1'b1}} : sum[CNT_W-1:0];
    end
  endfunction

  // APB is not ready until the cycle after reset ends. A transfer that waits for it
  // captures its read data and error again in every waiting cycle, so it completes
  // with the values of the block out of reset.
  reg reg_open_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_open_q <= 1'b0;
    end else begin
      reg_open_q <= 1'b1;
    end
  end

  wire reg_ready = reg_open_q & rst_n;

  // APB decode
  reg reg_slverr_q;
  wire reg_setup = apb_psel & (~apb_penable | ~reg_ready);
  wire reg_write = apb_psel & apb_penable & apb_pwrite & reg_ready;
  wire [3:0] reg_page = apb_paddr[11:8];
  wire [2:0] reg_part = apb_paddr[6:4];
  wire [2:0] reg_stat_part = apb_paddr[7:5];
  wire [1:0] reg_part_field = apb_paddr[3:2];
  wire [2:0] reg_stat_field = apb_paddr[4:2];
  wire reg_aligned = (apb_paddr[1:0] == 2'b00);
  wire reg_part_hit = reg_aligned & (reg_page == PAGE_PART) & ~apb_paddr[7] & ({1'b0, reg_part} < PARTS_BUILT);
  wire reg_stat_hit = reg_aligned & (reg_page == PAGE_STAT) & ({1'b0, reg_stat_part} < PARTS_BUILT) &
      (reg_stat_field < STATS_BUILT);
  wire reg_wr_global = reg_write & reg_aligned & (apb_paddr[11:8] == 4'h0);
  wire reg_wr_part = reg_write & reg_part_hit & ~reg_slverr_q;

  // Partition 0 holds the host's write-back data, so a write that would leave it with no
  // way or no write-back entry is refused with PSLVERR and changes nothing
  wire reg_part0_refuse = apb_pwrite & reg_part_hit & (reg_part == 3'd0) &
      (((reg_part_field == PART_WAY_MASK) & ~|apb_pwdata[NUM_WAYS-1:0]) |
      ((reg_part_field == PART_QUOTA) & ~|apb_pwdata[16+:QUOTA_W]));
  wire reg_wr_err_clear = reg_wr_global & (apb_paddr == REG_ERR_CTRL) & apb_pwdata[0];
  wire reg_wr_stat_clear = reg_wr_global & (apb_paddr == REG_STAT_CTRL) & apb_pwdata[0];

  // Global configuration
  reg [MNT_INTERVAL_W-1:0] reg_mnt_interval_q;
  reg [IRQ_W-1:0] reg_irq_enable_q;
  reg [IRQ_W-1:0] reg_irq_status_q;
  reg [BASE_LO_W-1:0] reg_mnt_base_lo_q;
  reg [BASE_HI_W-1:0] reg_mnt_base_hi_q;
  reg [31:0] reg_mnt_lines_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_mnt_interval_q <= MNT_INTERVAL_RESET;
      reg_irq_enable_q   <= IRQ_ENABLE_RESET;
      reg_mnt_base_lo_q  <= {BASE_LO_W{1'b0}};
      reg_mnt_base_hi_q  <= {BASE_HI_W{1'b0}};
      reg_mnt_lines_q    <= 32'd0;
    end else if (reg_wr_global) begin
      if (apb_paddr == REG_MNT_INTERVAL) begin
        reg_mnt_interval_q <= apb_pwdata[MNT_INTERVAL_W-1:0];
      end
      if (apb_paddr == REG_IRQ_ENABLE) begin
        reg_irq_enable_q <= apb_pwdata[IRQ_W-1:0];
      end
      if (apb_paddr == REG_MNT_BASE_LO) begin
        reg_mnt_base_lo_q <= apb_pwdata[31:7];
      end
      if (apb_paddr == REG_MNT_BASE_HI) begin
        reg_mnt_base_hi_q <= apb_pwdata[BASE_HI_W-1:0];
      end
      if (apb_paddr == REG_MNT_LINES) begin
        reg_mnt_lines_q <= apb_pwdata;
      end
    end
  end

  // The maintenance engine decides whether a command is accepted
  assign mnt_cmd_wr = reg_wr_global & (apb_paddr == REG_MNT_CMD);
  assign mnt_cmd_data = apb_pwdata;
  assign mnt_ways_wr = reg_wr_part & (reg_part_field == PART_WAY_MASK);
  assign mnt_ways_part = reg_part;
  assign mnt_ways_data = apb_pwdata[NUM_WAYS-1:0];
  assign cfg_mnt_base = {reg_mnt_base_hi_q, reg_mnt_base_lo_q};
  assign cfg_mnt_lines = reg_mnt_lines_q;

  // Per-partition configuration and statistics
  wire [MAX_PARTS*CNT_W*NUM_STATS-1:0] reg_stats;
  wire [MAX_PARTS*32-1:0] reg_part_rd;

  genvar gp;
  generate
    for (gp = 0; gp < MAX_PARTS; gp = gp + 1) begin : g_part
      if (gp < NUM_PARTS) begin : g_on
        reg en_q;
        reg [NUM_WAYS-1:0] way_mask_q;
        reg [QUOTA_W-1:0] hnq_quota_q;
        reg [QUOTA_W-1:0] ms_quota_q;
        reg [QUOTA_W-1:0] wb_quota_q;
        reg [WEIGHT_W-1:0] ing_weight_q;
        reg [WEIGHT_W-1:0] mem_weight_q;
        reg [CNT_W-1:0] slots_q;
        reg [CNT_W-1:0] hits_q;
        reg [CNT_W-1:0] misses_q;
        reg [CNT_W-1:0] rbeats_q;
        reg [CNT_W-1:0] wbeats_q;
        reg [31:0] rd_data;

        wire wr = reg_wr_part & (reg_part == gp);
        wire slot = st_slot_valid & (st_slot_part == gp);
        wire rbeat = st_rbeat_valid & (st_rbeat_part == gp);
        wire wbeat = st_wbeat_valid & (st_wbeat_part == gp);

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            en_q <= 1'b1;
            way_mask_q <= {NUM_WAYS{1'b1}};
            hnq_quota_q <= HNQ_QUOTA_RESET;
            ms_quota_q <= MS_QUOTA_RESET;
            wb_quota_q <= WB_QUOTA_RESET;
            ing_weight_q <= WEIGHT_RESET;
            mem_weight_q <= WEIGHT_RESET;
          end else if (wr) begin
            case (reg_part_field)
              PART_CTRL: en_q <= apb_pwdata[0];
              PART_WAY_MASK: way_mask_q <= apb_pwdata[NUM_WAYS-1:0];
              PART_QUOTA: begin
                hnq_quota_q <= apb_pwdata[0+:QUOTA_W];
                ms_quota_q  <= apb_pwdata[8+:QUOTA_W];
                wb_quota_q  <= apb_pwdata[16+:QUOTA_W];
              end
              PART_WEIGHT: begin
                ing_weight_q <= apb_pwdata[0+:WEIGHT_W];
                mem_weight_q <= apb_pwdata[8+:WEIGHT_W];
              end
            endcase
          end
        end

        // A clear in the same cycle as an event wins
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            slots_q  <= {CNT_W{1'b0}};
            hits_q   <= {CNT_W{1'b0}};
            misses_q <= {CNT_W{1'b0}};
            rbeats_q <= {CNT_W{1'b0}};
            wbeats_q <= {CNT_W{1'b0}};
          end else if (reg_wr_stat_clear) begin
            slots_q  <= {CNT_W{1'b0}};
            hits_q   <= {CNT_W{1'b0}};
            misses_q <= {CNT_W{1'b0}};
            rbeats_q <= {CNT_W{1'b0}};
            wbeats_q <= {CNT_W{1'b0}};
          end else begin
            slots_q  <= sat_add(slots_q, {3'd0, slot});
            hits_q   <= sat_add(hits_q, {3'd0, slot & st_hit});
            misses_q <= sat_add(misses_q, {3'd0, slot & st_miss});
            rbeats_q <= sat_add(rbeats_q, {3'd0, rbeat});
            wbeats_q <= sat_add(wbeats_q, {3'd0, wbeat});
          end
        end

        always @(*) begin
          rd_data = 32'd0;
          case (reg_part_field)
            PART_CTRL: rd_data[0] = en_q;
            PART_WAY_MASK: rd_data[NUM_WAYS-1:0] = way_mask_q;
            PART_QUOTA: rd_data[23:0] = {wb_quota_q, ms_quota_q, hnq_quota_q};
            PART_WEIGHT: rd_data[15:0] = {mem_weight_q, ing_weight_q};
          endcase
        end

        assign cfg_part_en[gp] = en_q;
        assign cfg_way_mask[gp*NUM_WAYS+:NUM_WAYS] = way_mask_q;
        assign cfg_hnq_quota[gp*QUOTA_W+:QUOTA_W] = hnq_quota_q;
        assign cfg_ms_quota[gp*QUOTA_W+:QUOTA_W] = ms_quota_q;
        assign cfg_wb_quota[gp*QUOTA_W+:QUOTA_W] = wb_quota_q;
        assign cfg_ing_weight[gp*WEIGHT_W+:WEIGHT_W] = ing_weight_q;
        assign cfg_mem_weight[gp*WEIGHT_W+:WEIGHT_W] = mem_weight_q;
        assign reg_stats[(gp*NUM_STATS+STAT_SLOTS)*CNT_W+:CNT_W] = slots_q;
        assign reg_stats[(gp*NUM_STATS+STAT_HITS)*CNT_W+:CNT_W] = hits_q;
        assign reg_stats[(gp*NUM_STATS+STAT_MISSES)*CNT_W+:CNT_W] = misses_q;
        assign reg_stats[(gp*NUM_STATS+STAT_RBEATS)*CNT_W+:CNT_W] = rbeats_q;
        assign reg_stats[(gp*NUM_STATS+STAT_WBEATS)*CNT_W+:CNT_W] = wbeats_q;
        assign reg_part_rd[gp*32+:32] = rd_data;
      end else begin : g_off
        // Partitions that are not built stay disabled with no ways and no quota
        assign cfg_part_en[gp] = 1'b0;
        assign cfg_way_mask[gp*NUM_WAYS+:NUM_WAYS] = {NUM_WAYS{1'b0}};
        assign cfg_hnq_quota[gp*QUOTA_W+:QUOTA_W] = {QUOTA_W{1'b0}};
        assign cfg_ms_quota[gp*QUOTA_W+:QUOTA_W] = {QUOTA_W{1'b0}};
        assign cfg_wb_quota[gp*QUOTA_W+:QUOTA_W] = {QUOTA_W{1'b0}};
        assign cfg_ing_weight[gp*WEIGHT_W+:WEIGHT_W] = WEIGHT_RESET;
        assign cfg_mem_weight[gp*WEIGHT_W+:WEIGHT_W] = WEIGHT_RESET;
        assign reg_stats[gp*NUM_STATS*CNT_W+:NUM_STATS*CNT_W] = {(NUM_STATS * CNT_W) {1'b0}};
        assign reg_part_rd[gp*32+:32] = 32'd0;
      end
    end
  endgenerate

  // Error events: count every one, and log one per cycle, uncorrectable first, then
  // correctable, then malformed requests, lowest source first within a class
  reg [3:0] err_corr_step;
  reg [3:0] err_uncorr_step;
  reg err_log;
  reg [ERRSRC_W-1:0] err_log_src;
  reg err_log_uncorr;
  reg [1:0] err_log_class;
  integer s;

  // The data array reports every bank's event by count, up to eight in a cycle
  always @(*) begin
    err_corr_step = ev_data_corr_cnt;
    err_uncorr_step = ev_data_uncorr_cnt;
    err_log = 1'b0;
    err_log_src = {ERRSRC_W{1'b0}};
    err_log_uncorr = 1'b0;
    err_log_class = 2'd0;
    for (s = NUM_ERR_SRCS - 1; s >= 0; s = s - 1) begin
      if (ev_err_valid[s] && s != ERRSRC_REQ && s != ERRSRC_DATA) begin
        if (ev_err_uncorr[s]) begin
          err_uncorr_step = err_uncorr_step + 4'd1;
        end else begin
          err_corr_step = err_corr_step + 4'd1;
        end
      end
    end
    for (s = NUM_ERR_SRCS - 1; s >= 0; s = s - 1) begin
      if (ev_err_valid[s]) begin
        if (s == ERRSRC_REQ) begin
          if (err_log_class == 2'd0) begin
            err_log = 1'b1;
            err_log_src = s[ERRSRC_W-1:0];
            err_log_uncorr = 1'b0;
            err_log_class = 2'd1;
          end
        end else if (ev_err_uncorr[s]) begin
          err_log = 1'b1;
          err_log_src = s[ERRSRC_W-1:0];
          err_log_uncorr = 1'b1;
          err_log_class = 2'd3;
        end else if (err_log_class != 2'd3) begin
          err_log = 1'b1;
          err_log_src = s[ERRSRC_W-1:0];
          err_log_uncorr = 1'b0;
          err_log_class = 2'd2;
        end
      end
    end
  end

  reg [CNT_W-1:0] err_corr_cnt_q;
  reg [CNT_W-1:0] err_uncorr_cnt_q;
  reg [CNT_W-1:0] err_req_cnt_q;
  reg err_valid_q;
  reg [ADDR_W-1:0] err_addr_q;
  reg [ERR_SYN_W-1:0] err_syn_q;
  reg [ERRSRC_W-1:0] err_src_q;
  reg err_uncorr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_corr_cnt_q <= {CNT_W{1'b0}};
      err_uncorr_cnt_q <= {CNT_W{1'b0}};
      err_req_cnt_q <= {CNT_W{1'b0}};
      err_valid_q <= 1'b0;
      err_addr_q <= {ADDR_W{1'b0}};
      err_syn_q <= {ERR_SYN_W{1'b0}};
      err_src_q <= {ERRSRC_W{1'b0}};
      err_uncorr_q <= 1'b0;
    end else if (reg_wr_err_clear) begin
      err_corr_cnt_q <= {CNT_W{1'b0}};
      err_uncorr_cnt_q <= {CNT_W{1'b0}};
      err_req_cnt_q <= {CNT_W{1'b0}};
      err_valid_q <= 1'b0;
    end else begin
      err_corr_cnt_q <= sat_add(err_corr_cnt_q, err_corr_step);
      err_uncorr_cnt_q <= sat_add(err_uncorr_cnt_q, err_uncorr_step);
      err_req_cnt_q <= sat_add(err_req_cnt_q, ev_req_err_cnt);
      if (err_log) begin
        err_valid_q <= 1'b1;
        err_addr_q <= ev_err_addr[err_log_src*ADDR_W+:ADDR_W];
        err_syn_q <= ev_err_syn[err_log_src*ERR_SYN_W+:ERR_SYN_W];
        err_src_q <= err_log_src;
        err_uncorr_q <= err_log_uncorr;
      end
    end
  end

  // Interrupt status: a new event wins over a clear of the same bit
  wire [IRQ_W-1:0] irq_set;
  assign irq_set[IRQ_UNCORR] = (err_uncorr_step != 4'd0);
  assign irq_set[IRQ_CORR] = (err_corr_step != 4'd0);
  assign irq_set[IRQ_MNT] = ev_mnt_done;
  assign irq_set[IRQ_MNT_ERR] = ev_mnt_err;
  wire [IRQ_W-1:0] irq_clear = (reg_wr_global && apb_paddr == REG_IRQ_STATUS) ?
      apb_pwdata[IRQ_W-1:0] : {IRQ_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_irq_status_q <= {IRQ_W{1'b0}};
    end else begin
      reg_irq_status_q <= (reg_irq_status_q & ~irq_clear) | irq_set;
    end
  end


  // Directory counters
  reg [CNT_W-1:0] dir_grants_q;
  reg [CNT_W-1:0] dir_recalls_q;
  reg [CNT_W-1:0] dir_evicts_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dir_grants_q  <= {CNT_W{1'b0}};
      dir_recalls_q <= {CNT_W{1'b0}};
      dir_evicts_q  <= {CNT_W{1'b0}};
    end else if (reg_wr_stat_clear) begin
      dir_grants_q  <= {CNT_W{1'b0}};
      dir_recalls_q <= {CNT_W{1'b0}};
      dir_evicts_q  <= {CNT_W{1'b0}};
    end else begin
      dir_grants_q  <= sat_add(dir_grants_q, {3'd0, st_dir_grant});
      dir_recalls_q <= sat_add(dir_recalls_q, {3'd0, st_dir_recall});
      dir_evicts_q  <= sat_add(dir_evicts_q, {3'd0, st_dir_evict});
    end
  end

  // Read data, selected in the setup phase
  wire [NUM_STATS*CNT_W-1:0] reg_stat_sel = reg_stats[reg_stat_part*NUM_STATS*CNT_W+:NUM_STATS*CNT_W];
  reg [31:0] reg_rd_data;
  reg reg_rd_hit;
  always @(*) begin
    reg_rd_data = 32'd0;
    reg_rd_hit  = 1'b1;
    if (reg_part_hit) begin
      reg_rd_data = reg_part_rd[reg_part*32+:32];
    end else if (reg_stat_hit) begin
      reg_rd_data = reg_stat_sel[reg_stat_field*CNT_W+:CNT_W];
    end else begin
      case (apb_paddr)
        REG_ID: reg_rd_data = ID_VALUE;
        REG_VERSION: reg_rd_data = VERSION_VALUE;
        REG_BUILD0: reg_rd_data = {NUM_PORTS[7:0], NUM_WAYS[7:0], CAPACITY_KIB[15:0]};
        REG_BUILD1: reg_rd_data = {WBB_ENTRIES[7:0], NUM_PARTS[7:0], NUM_MSHRS[15:0]};
        REG_BUILD2: reg_rd_data = {16'd0, HNQ_ENTRIES[15:0]};
        REG_STATUS: reg_rd_data = {31'd0, init_done};
        REG_MNT_INTERVAL: reg_rd_data = {{(32 - MNT_INTERVAL_W) {1'b0}}, reg_mnt_interval_q};
        REG_IRQ_STATUS: reg_rd_data = {{(32 - IRQ_W) {1'b0}}, reg_irq_status_q};
        REG_IRQ_ENABLE: reg_rd_data = {{(32 - IRQ_W) {1'b0}}, reg_irq_enable_q};
        REG_ERR_CTRL: reg_rd_data = 32'd0;
        REG_ERR_CORR_CNT: reg_rd_data = err_corr_cnt_q;
        REG_ERR_UNCORR_CNT: reg_rd_data = err_uncorr_cnt_q;
        REG_ERR_REQ_CNT: reg_rd_data = err_req_cnt_q;
        REG_ERR_ADDR_LO: reg_rd_data = err_addr_q[31:0];
        REG_ERR_ADDR_HI: reg_rd_data = {{(64 - ADDR_W) {1'b0}}, err_addr_q[ADDR_W-1:32]};
        REG_ERR_INFO: reg_rd_data = {err_valid_q, 14'd0, err_uncorr_q, 5'd0, err_src_q, err_syn_q};
        REG_STAT_CTRL: reg_rd_data = 32'd0;
        REG_MNT_CMD: reg_rd_data = mnt_cmd;
        REG_MNT_BASE_LO: reg_rd_data = {reg_mnt_base_lo_q, 7'd0};
        REG_MNT_BASE_HI: reg_rd_data = {{(32 - BASE_HI_W) {1'b0}}, reg_mnt_base_hi_q};
        REG_MNT_LINES: reg_rd_data = reg_mnt_lines_q;
        REG_MNT_STATUS: reg_rd_data = mnt_status;
        REG_MNT_PROGRESS: reg_rd_data = mnt_progress;
        REG_MNT_WB: reg_rd_data = mnt_wb_count;
        REG_MNT_DROP: reg_rd_data = mnt_drop_count;
        REG_DIR_GRANTS: reg_rd_data = dir_grants_q;
        REG_DIR_RECALLS: reg_rd_data = dir_recalls_q;
        REG_DIR_EVICTS: reg_rd_data = dir_evicts_q;
        default: reg_rd_hit = 1'b0;
      endcase
    end
  end

  reg [31:0] reg_prdata_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_prdata_q <= 32'd0;
      reg_slverr_q <= 1'b0;
    end else if (reg_setup) begin
      reg_prdata_q <= (reg_rd_hit && !apb_pwrite) ? reg_rd_data : 32'd0;
      reg_slverr_q <= ~reg_rd_hit | reg_part0_refuse;
    end
  end

  assign apb_prdata = reg_prdata_q;
  assign apb_pready = reg_ready;
  assign apb_pslverr = reg_slverr_q & apb_psel & apb_penable & reg_ready;
  assign irq = |(reg_irq_status_q & reg_irq_enable_q);
  assign cfg_mnt_interval = reg_mnt_interval_q;

endmodule
