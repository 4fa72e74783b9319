// Unit testbench of the configuration and error-log registers
module tb_regs;

  localparam int CAPACITY_KIB = 1024;
  localparam int NUM_WAYS = 16;
  localparam int NUM_PORTS = 8;
  localparam int NUM_MSHRS = 128;
  localparam int NUM_PARTS = 8;

`include "dsy_params.vh"
`include "dsy_defs.vh"

  localparam longint WATCHDOG = 1_000_000;

  logic clk;
  logic rst_n;
  logic init_done;
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;
  wire irq;
  wire [MAX_PARTS-1:0] cfg_part_en;
  wire [MAX_PARTS*NUM_WAYS-1:0] cfg_way_mask;
  wire [MAX_PARTS*QUOTA_W-1:0] cfg_hnq_quota;
  wire [MAX_PARTS*QUOTA_W-1:0] cfg_ms_quota;
  wire [MAX_PARTS*QUOTA_W-1:0] cfg_wb_quota;
  wire [MAX_PARTS*WEIGHT_W-1:0] cfg_ing_weight;
  wire [MAX_PARTS*WEIGHT_W-1:0] cfg_mem_weight;
  wire [MNT_INTERVAL_W-1:0] cfg_mnt_interval;
  wire [LINE_W-1:0] cfg_mnt_base;
  wire [31:0] cfg_mnt_lines;
  wire mnt_cmd_wr;
  wire [31:0] mnt_cmd_data;
  wire mnt_ways_wr;
  wire [PART_W-1:0] mnt_ways_part;
  wire [NUM_WAYS-1:0] mnt_ways_data;
  logic [31:0] mnt_in[5];
  logic ev_mnt_done;
  logic ev_mnt_err;
  logic [NUM_ERR_SRCS-1:0] ev_err_valid;
  logic [NUM_ERR_SRCS-1:0] ev_err_uncorr;
  logic [NUM_ERR_SRCS*ADDR_W-1:0] ev_err_addr;
  logic [NUM_ERR_SRCS*ERR_SYN_W-1:0] ev_err_syn;
  logic [3:0] ev_req_err_cnt;
  logic [3:0] ev_data_corr_cnt;
  logic [3:0] ev_data_uncorr_cnt;
  logic st_slot_valid;
  logic [PART_W-1:0] st_slot_part;
  logic st_hit;
  logic st_miss;
  logic st_rbeat_valid;
  logic [PART_W-1:0] st_rbeat_part;
  logic st_wbeat_valid;
  logic st_dir_grant;
  logic st_dir_recall;
  logic st_dir_evict;
  logic [PART_W-1:0] st_wbeat_part;

  dsy_regs #(
      .CAPACITY_KIB(CAPACITY_KIB),
      .NUM_WAYS(NUM_WAYS),
      .NUM_PORTS(NUM_PORTS),
      .NUM_MSHRS(NUM_MSHRS),
      .NUM_PARTS(NUM_PARTS)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(init_done),
      .apb_psel(psel),
      .apb_penable(penable),
      .apb_pwrite(pwrite),
      .apb_paddr(paddr),
      .apb_pwdata(pwdata),
      .apb_prdata(prdata),
      .apb_pready(pready),
      .apb_pslverr(pslverr),
      .irq(irq),
      .cfg_part_en(cfg_part_en),
      .cfg_way_mask(cfg_way_mask),
      .cfg_hnq_quota(cfg_hnq_quota),
      .cfg_ms_quota(cfg_ms_quota),
      .cfg_wb_quota(cfg_wb_quota),
      .cfg_ing_weight(cfg_ing_weight),
      .cfg_mem_weight(cfg_mem_weight),
      .cfg_mnt_interval(cfg_mnt_interval),
      .cfg_mnt_base(cfg_mnt_base),
      .cfg_mnt_lines(cfg_mnt_lines),
      .mnt_cmd_wr(mnt_cmd_wr),
      .mnt_cmd_data(mnt_cmd_data),
      .mnt_ways_wr(mnt_ways_wr),
      .mnt_ways_part(mnt_ways_part),
      .mnt_ways_data(mnt_ways_data),
      .mnt_cmd(mnt_in[0]),
      .mnt_status(mnt_in[1]),
      .mnt_progress(mnt_in[2]),
      .mnt_wb_count(mnt_in[3]),
      .mnt_drop_count(mnt_in[4]),
      .ev_mnt_done(ev_mnt_done),
      .ev_mnt_err(ev_mnt_err),
      .ev_err_valid(ev_err_valid),
      .ev_err_uncorr(ev_err_uncorr),
      .ev_err_addr(ev_err_addr),
      .ev_err_syn(ev_err_syn),
      .ev_req_err_cnt(ev_req_err_cnt),
      .ev_data_corr_cnt(ev_data_corr_cnt),
      .ev_data_uncorr_cnt(ev_data_uncorr_cnt),
      .st_slot_valid(st_slot_valid),
      .st_slot_part(st_slot_part),
      .st_hit(st_hit),
      .st_miss(st_miss),
      .st_rbeat_valid(st_rbeat_valid),
      .st_rbeat_part(st_rbeat_part),
      .st_wbeat_valid(st_wbeat_valid),
      .st_wbeat_part(st_wbeat_part),
      .st_dir_grant(st_dir_grant),
      .st_dir_recall(st_dir_recall),
      .st_dir_evict(st_dir_evict)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Register model, from the register map
  bit m_en[MAX_PARTS];
  int unsigned m_ways[MAX_PARTS];
  int unsigned m_quota[MAX_PARTS];
  int unsigned m_weight[MAX_PARTS];
  int unsigned m_mnt;
  int unsigned m_mnt_base_lo;
  int unsigned m_mnt_base_hi;
  int unsigned m_mnt_lines;
  int unsigned m_irq_en;
  int unsigned m_irq_status;
  int unsigned m_corr;
  int unsigned m_uncorr;
  int unsigned m_req;
  bit m_err_valid;
  longint unsigned m_err_addr;
  int unsigned m_err_syn;
  int unsigned m_err_src;
  bit m_err_uncorr;
  int unsigned m_stat[MAX_PARTS][5];
  int unsigned m_dir[3];

  // Unmapped and unaligned addresses that must answer PSLVERR
  int unsigned unmapped_list[] = '{'h001, 'h01c, 'h028, 'h02c, 'h04c, 'h054, 'h0fc, 'h180, 'h1f0,
                                   'h214, 'h218, 'h21c, 'h300, 'h400, 'hffc, 'h102};

  // Read expectation captured in the setup phase
  int unsigned expect_data;
  bit expect_err;
  longint cycles;
  bit events_on;
  int event_pct;

  function automatic int unsigned way_all();
    return (NUM_WAYS == 32) ? 32'hffff_ffff : (32'd1 << NUM_WAYS) - 1;
  endfunction

  task automatic model_reset();
    for (int p = 0; p < MAX_PARTS; p++) begin
      bit built = (p < NUM_PARTS);
      m_en[p] = built;
      m_ways[p] = built ? way_all() : 0;
      m_quota[p] = built ? ((HNQ_ENTRIES / NUM_PARTS) | ((NUM_MSHRS / NUM_PARTS) << 8) |
                            ((WBB_ENTRIES / NUM_PARTS > 0 ? WBB_ENTRIES / NUM_PARTS : 1) << 16)) : 0;
      m_weight[p] = 32'h0101;
      for (int k = 0; k < 5; k++) m_stat[p][k] = 0;
    end
    for (int k = 0; k < 3; k++) m_dir[k] = 0;
    m_mnt = 16;
    m_mnt_base_lo = 0;
    m_mnt_base_hi = 0;
    m_mnt_lines = 0;
    m_irq_en = 1;
    m_irq_status = 0;
    m_corr = 0;
    m_uncorr = 0;
    m_req = 0;
    m_err_valid = 0;
    m_err_addr = 0;
    m_err_syn = 0;
    m_err_src = 0;
    m_err_uncorr = 0;
    cycles = 0;
  endtask

  // Expected read of one address; err is set for an unmapped one
  function automatic int unsigned model_read(int unsigned addr, output bit err);
    int p;
    err = 0;
    if (addr[1:0] != 0) begin
      err = 1;
      return 0;
    end
    if (addr >= 'h100 && addr < 'h180) begin
      p = (addr - 'h100) / 16;
      if (p >= NUM_PARTS) begin
        err = 1;
        return 0;
      end
      case ((addr / 4) % 4)
        0: return m_en[p];
        1: return m_ways[p];
        2: return m_quota[p];
        default: return m_weight[p];
      endcase
    end
    if (addr >= 'h200 && addr < 'h300) begin
      p = (addr - 'h200) / 32;
      if (p >= NUM_PARTS || ((addr / 4) % 8) >= 5) begin
        err = 1;
        return 0;
      end
      return m_stat[p][(addr/4)%8];
    end
    case (addr)
      'h000: return 32'h44534c32;
      'h004: return 32'h00010000;
      'h008: return CAPACITY_KIB | (NUM_WAYS << 16) | (NUM_PORTS << 24);
      'h00c: return NUM_MSHRS | (NUM_PARTS << 16) | (WBB_ENTRIES << 24);
      'h010: return HNQ_ENTRIES;
      'h014: return init_done;
      'h018: return m_mnt;
      'h020: return m_irq_status;
      'h024: return m_irq_en;
      'h030: return 0;
      'h034: return m_corr;
      'h038: return m_uncorr;
      'h03c: return m_req;
      'h040: return m_err_addr[31:0];
      'h044: return m_err_addr[47:32];
      'h048: return (m_err_valid << 31) | (m_err_uncorr << 16) | (m_err_src << 8) | m_err_syn;
      'h050: return 0;
      'h060: return mnt_in[0];
      'h064: return m_mnt_base_lo;
      'h068: return m_mnt_base_hi;
      'h06c: return m_mnt_lines;
      'h070, 'h074, 'h078, 'h07c: return mnt_in[(addr-'h06c)/4];
      'h080: return m_dir[0];
      'h084: return m_dir[1];
      'h088: return m_dir[2];
      default: begin
        err = 1;
        return 0;
      end
    endcase
  endfunction

  // Partition 0 must keep a way and a write-back entry
  function automatic bit part0_refused(int unsigned addr, int unsigned data);
    if (addr == 'h104) return (data & way_all()) == 0;
    if (addr == 'h108) return data[23:16] == 0;
    return 0;
  endfunction

  task automatic model_write(int unsigned addr, int unsigned data);
    int p;
    if (addr[1:0] != 0 || part0_refused(addr, data)) return;
    if (addr >= 'h100 && addr < 'h180) begin
      p = (addr - 'h100) / 16;
      if (p >= NUM_PARTS) return;
      case ((addr / 4) % 4)
        0: m_en[p] = data[0];
        1: m_ways[p] = data & way_all();
        2: m_quota[p] = data & 32'h00ff_ffff;
        default: m_weight[p] = data & 32'h0000_ffff;
      endcase
      return;
    end
    case (addr)
      'h018: m_mnt = data & 32'hffff;
      'h020: m_irq_status &= ~(data & 15);
      'h024: m_irq_en = data & 15;
      'h064: m_mnt_base_lo = data & 32'hffff_ff80;
      'h068: m_mnt_base_hi = data & 32'hffff;
      'h06c: m_mnt_lines = data;
      'h030: begin
        if (data[0]) begin
          m_corr = 0;
          m_uncorr = 0;
          m_req = 0;
          m_err_valid = 0;
        end
      end
      'h050: begin
        if (data[0]) begin
          for (int q = 0; q < MAX_PARTS; q++) for (int k = 0; k < 5; k++) m_stat[q][k] = 0;
        end
      end
      default: ;
    endcase
  endtask

  function automatic int unsigned sat(longint unsigned value);
    return (value > 32'hffff_ffff) ? 32'hffff_ffff : value;
  endfunction

  // Model step: read capture, events, then the write of an access phase
  always @(posedge clk) begin
    if (rst_n) begin
      bit stat_clear;
      bit err_clear;
      int corr_step;
      int uncorr_step;
      int log_src;
      int log_class;
      cycles++;
      if (cycles > WATCHDOG) $fatal(1, "watchdog");

      if (psel && (!penable || !pready)) begin
        expect_data = pwrite ? 0 : model_read(paddr, expect_err);
        if (pwrite) begin
          void'(model_read(paddr, expect_err));
          if (part0_refused(paddr, pwdata)) expect_err = 1;
        end
      end

      stat_clear = psel && penable && pready && pwrite && paddr == 'h050 && pwdata[0];
      err_clear = psel && penable && pready && pwrite && paddr == 'h030 && pwdata[0];

      // Statistics
      if (!stat_clear) begin
        if (st_slot_valid && st_slot_part < NUM_PARTS) begin
          m_stat[st_slot_part][0] = sat(longint'(m_stat[st_slot_part][0]) + 1);
          if (st_hit) m_stat[st_slot_part][1] = sat(longint'(m_stat[st_slot_part][1]) + 1);
          if (st_miss) m_stat[st_slot_part][2] = sat(longint'(m_stat[st_slot_part][2]) + 1);
        end
        if (st_rbeat_valid && st_rbeat_part < NUM_PARTS) m_stat[st_rbeat_part][3]++;
        if (st_wbeat_valid && st_wbeat_part < NUM_PARTS) m_stat[st_wbeat_part][4]++;
        if (st_dir_grant) m_dir[0]++;
        if (st_dir_recall) m_dir[1]++;
        if (st_dir_evict) m_dir[2]++;
      end else begin
        for (int k = 0; k < 3; k++) m_dir[k] = 0;
      end

      // Error log
      corr_step = 0;
      uncorr_step = 0;
      log_src = -1;
      log_class = 0;
      for (int s = 0; s < NUM_ERR_SRCS; s++) begin
        int cls;
        if (!ev_err_valid[s]) continue;
        cls = (s == ERRSRC_REQ) ? 1 : (ev_err_uncorr[s] ? 3 : 2);
        // Data-array events are counted from the array's own counts
        if (cls == 3 && s != ERRSRC_DATA) uncorr_step++;
        if (cls == 2 && s != ERRSRC_DATA) corr_step++;
        if (cls > log_class) begin
          log_class = cls;
          log_src = s;
        end
      end
      corr_step += ev_data_corr_cnt;
      uncorr_step += ev_data_uncorr_cnt;
      if (uncorr_step > 0) m_irq_status |= 1;
      if (corr_step > 0) m_irq_status |= 2;
      if (ev_mnt_done) m_irq_status |= 4;
      if (ev_mnt_err) m_irq_status |= 8;
      if (!err_clear) begin
        m_corr = sat(longint'(m_corr) + corr_step);
        m_uncorr = sat(longint'(m_uncorr) + uncorr_step);
        m_req = sat(longint'(m_req) + ev_req_err_cnt);
        if (log_src >= 0) begin
          m_err_valid = 1;
          m_err_addr = ev_err_addr[log_src*ADDR_W+:ADDR_W];
          m_err_syn = ev_err_syn[log_src*ERR_SYN_W+:ERR_SYN_W];
          m_err_src = log_src;
          m_err_uncorr = (log_class == 3);
        end
      end

      // Write of an access phase; a new interrupt event wins over its clear
      if (psel && penable && pready && pwrite) begin
        model_write(paddr, pwdata);
        if (uncorr_step > 0) m_irq_status |= 1;
        if (corr_step > 0) m_irq_status |= 2;
        if (ev_mnt_done) m_irq_status |= 4;
        if (ev_mnt_err) m_irq_status |= 8;
      end
    end
  end

  // Maintenance strobes follow the APB access phase that writes them
  always @(posedge clk) begin
    if (rst_n) begin
      bit wr;
      bit ways;
      wr = psel && penable && pready && pwrite && paddr[1:0] == 0;
      ways = wr && paddr >= 'h100 && paddr < 'h100 + 16 * NUM_PARTS && paddr[3:2] == 1 &&
          !part0_refused(paddr, pwdata);
      if (mnt_cmd_wr !== (wr && paddr == 'h060)) $fatal(1, "mnt_cmd_wr %b", mnt_cmd_wr);
      if (mnt_cmd_wr && mnt_cmd_data !== pwdata) $fatal(1, "mnt_cmd_data %h", mnt_cmd_data);
      if (mnt_ways_wr !== ways) $fatal(1, "mnt_ways_wr %b at %h", mnt_ways_wr, paddr);
      if (ways && (mnt_ways_part !== PART_W'((paddr - 'h100) / 16) ||
                   mnt_ways_data !== NUM_WAYS'(pwdata)))
        $fatal(1, "mnt_ways part %0d data %h", mnt_ways_part, mnt_ways_data);
    end
  end

  // Configuration outputs and irq against the model, every cycle
  always @(negedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < MAX_PARTS; p++) begin
        if (cfg_part_en[p] !== m_en[p]) $fatal(1, "cfg_part_en[%0d] %b, model %b", p, cfg_part_en[p], m_en[p]);
        if (cfg_way_mask[p*NUM_WAYS+:NUM_WAYS] !== NUM_WAYS'(m_ways[p])) $fatal(1, "cfg_way_mask[%0d]", p);
        if (cfg_hnq_quota[p*QUOTA_W+:QUOTA_W] !== m_quota[p][7:0]) $fatal(1, "cfg_hnq_quota[%0d]", p);
        if (cfg_ms_quota[p*QUOTA_W+:QUOTA_W] !== m_quota[p][15:8]) $fatal(1, "cfg_ms_quota[%0d]", p);
        if (cfg_wb_quota[p*QUOTA_W+:QUOTA_W] !== m_quota[p][23:16]) $fatal(1, "cfg_wb_quota[%0d]", p);
        if (cfg_ing_weight[p*WEIGHT_W+:WEIGHT_W] !== m_weight[p][7:0]) $fatal(1, "cfg_ing_weight[%0d]", p);
        if (cfg_mem_weight[p*WEIGHT_W+:WEIGHT_W] !== m_weight[p][15:8]) $fatal(1, "cfg_mem_weight[%0d]", p);
      end
      if (cfg_mnt_interval !== MNT_INTERVAL_W'(m_mnt)) $fatal(1, "cfg_mnt_interval");
      if (cfg_mnt_base !== LINE_W'({m_mnt_base_hi, m_mnt_base_lo} >> 7)) $fatal(1, "cfg_mnt_base");
      if (cfg_mnt_lines !== m_mnt_lines) $fatal(1, "cfg_mnt_lines");
      if (irq !== |(m_irq_status & m_irq_en)) $fatal(1, "irq %b, model status %0d enable %0d", irq, m_irq_status, m_irq_en);
    end
  end

  // Random events
  always @(negedge clk) begin
    if (events_on && $urandom_range(99) < event_pct) begin
      st_slot_valid <= $urandom_range(1);
      st_slot_part <= PART_W'($urandom);
      st_hit <= $urandom_range(1);
      st_miss <= $urandom_range(1);
      st_rbeat_valid <= $urandom_range(1);
      st_rbeat_part <= PART_W'($urandom);
      st_wbeat_valid <= $urandom_range(1);
      st_wbeat_part <= PART_W'($urandom);
      st_dir_grant <= $urandom_range(1);
      st_dir_recall <= $urandom_range(1);
      st_dir_evict <= $urandom_range(1);
      begin
        // Data-array counts agree with its logged event, up to one event per bank
        logic [NUM_ERR_SRCS-1:0] v = NUM_ERR_SRCS'($urandom) & NUM_ERR_SRCS'($urandom);
        logic [NUM_ERR_SRCS-1:0] u = NUM_ERR_SRCS'($urandom);
        int c = v[ERRSRC_DATA] ? $urandom_range(3) : 0;
        int n = v[ERRSRC_DATA] ? $urandom_range(3) : 0;
        if (v[ERRSRC_DATA] && u[ERRSRC_DATA]) n++;
        if (v[ERRSRC_DATA] && !u[ERRSRC_DATA]) c++;
        ev_err_valid <= v;
        ev_err_uncorr <= u;
        ev_data_corr_cnt <= 4'(c);
        ev_data_uncorr_cnt <= 4'(n);
      end
      for (int s = 0; s < NUM_ERR_SRCS; s++) begin
        ev_err_addr[s*ADDR_W+:ADDR_W] <= {$urandom, $urandom};
        ev_err_syn[s*ERR_SYN_W+:ERR_SYN_W] <= ERR_SYN_W'($urandom);
      end
      ev_req_err_cnt <= 4'($urandom_range(10));
      ev_mnt_done <= $urandom_range(3) == 0;
      ev_mnt_err <= $urandom_range(3) == 0;
      foreach (mnt_in[k]) mnt_in[k] <= $urandom;
    end else begin
      ev_mnt_done <= 0;
      ev_mnt_err <= 0;
      st_slot_valid <= 0;
      st_rbeat_valid <= 0;
      st_wbeat_valid <= 0;
      st_dir_grant <= 0;
      st_dir_recall <= 0;
      st_dir_evict <= 0;
      ev_err_valid <= '0;
      ev_req_err_cnt <= 0;
      ev_data_corr_cnt <= 0;
      ev_data_uncorr_cnt <= 0;
    end
  end

  // APB master
  task automatic apb_access(input bit write, input int unsigned addr, input int unsigned data,
                            output int unsigned rdata, output bit err, input bit now = 0);
    if (!now) @(negedge clk);
    psel = 1;
    penable = 0;
    pwrite = write;
    paddr = 12'(addr);
    pwdata = data;
    @(negedge clk);
    penable = 1;
    @(posedge clk);
    while (!pready) @(posedge clk);
    rdata = prdata;
    err = pslverr;
    if (err !== expect_err) $fatal(1, "addr %h: PSLVERR %b, model %b", addr, err, expect_err);
    if (!write && rdata !== expect_data) $fatal(1, "addr %h: read %h, model %h", addr, rdata, expect_data);
    @(negedge clk);
    psel = 0;
    penable = 0;
  endtask

  task automatic apb_write(int unsigned addr, int unsigned data);
    int unsigned rdata;
    bit err;
    apb_access(1, addr, data, rdata, err);
  endtask

  task automatic apb_read(int unsigned addr, bit now = 0);
    int unsigned rdata;
    bit err;
    apb_access(0, addr, 0, rdata, err, now);
  endtask

  task automatic read_all();
    for (int unsigned a = 0; a < 'h300; a += 4) apb_read(a);
  endtask

  function automatic int unsigned random_addr();
    case ($urandom_range(3))
      0: return $urandom_range('h7f);
      1: return 'h100 + $urandom_range('h8f);
      2: return 'h200 + $urandom_range('hff);
      default: return $urandom_range('hfff);
    endcase
  endfunction

  // A write whose setup phase falls in reset, completed once PREADY rises
  task automatic held_write(int unsigned addr, int unsigned data);
    @(negedge clk);
    rst_n = 0;
    model_reset();
    psel = 1;
    penable = 0;
    pwrite = 1;
    paddr = 12'(addr);
    pwdata = data;
    @(negedge clk);
    penable = 1;
    repeat (4) begin
      @(negedge clk);
      if (pready) $fatal(1, "PREADY high in reset");
    end
    rst_n = 1;
    #1;
    if (pready) $fatal(1, "PREADY high in the cycle reset ends");
    @(negedge clk);
    if (!pready) $fatal(1, "PREADY low in the cycle after reset");
    if (pslverr !== expect_err) $fatal(1, "held write of %h: PSLVERR %b, model %b", addr, pslverr, expect_err);
    @(posedge clk);
    @(negedge clk);
    psel = 0;
    penable = 0;
  endtask

  task automatic reset_dut();
    rst_n = 0;
    psel = 0;
    penable = 0;
    pwrite = 0;
    paddr = 0;
    pwdata = 0;
    init_done = 0;
    events_on = 0;
    ev_err_valid = '0;
    ev_err_uncorr = '0;
    ev_err_addr = '0;
    ev_err_syn = '0;
    ev_req_err_cnt = 0;
    ev_data_corr_cnt = 0;
    ev_data_uncorr_cnt = 0;
    ev_mnt_done = 0;
    ev_mnt_err = 0;
    foreach (mnt_in[k]) mnt_in[k] = 32'h1000_0000 * k + k;
    st_slot_valid = 0;
    st_slot_part = 0;
    st_hit = 0;
    st_miss = 0;
    st_rbeat_valid = 0;
    st_rbeat_part = 0;
    st_wbeat_valid = 0;
    st_wbeat_part = 0;
    st_dir_grant = 0;
    st_dir_recall = 0;
    st_dir_evict = 0;
    model_reset();
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1;
  endtask

  initial begin
    string test;
    if (!$value$plusargs("test=%s", test)) test = "reset_values";
    event_pct = 50;
    reset_dut();

    case (test)
      // Every mapped address after reset, then the unmapped ones
      "reset_values": begin
        read_all();
        init_done = 1;
        apb_read('h014);
        foreach (unmapped_list[i]) apb_read(unmapped_list[i]);
      end

      // Random writes and reads over the whole map
      "readback": begin
        repeat (3000) begin
          automatic int unsigned a = random_addr();
          if ($urandom_range(1)) apb_write(a & ~3, $urandom);
          else apb_read(a);
        end
        read_all();
      end

      // Statistics and error events under random APB traffic, with clears
      "counters": begin
        events_on = 1;
        repeat (2000) begin
          automatic int unsigned a = random_addr() & ~3;
          case ($urandom_range(9))
            0: apb_write('h050, 1);
            1: apb_write('h030, 1);
            2: apb_write('h020, $urandom);
            3: apb_write('h024, $urandom);
            default: apb_read(a);
          endcase
        end
        events_on = 0;
        repeat (4) @(posedge clk);
        read_all();
      end

      // Reset in the middle of traffic, then an access in the first cycle after it
      "reset": begin
        events_on = 1;
        repeat (200) begin
          apb_write('h100 + 16 * $urandom_range(NUM_PARTS - 1) + 4 * $urandom_range(3), $urandom);
        end
        @(negedge clk);
        rst_n = 0;
        events_on = 0;
        model_reset();
        psel = 0;
        penable = 0;
        @(negedge clk);
        rst_n = 1;
        apb_read('h104, 1);
        read_all();
      end

      // A transfer started in reset waits for PREADY and completes on the block out of
      // reset; a write held there takes effect exactly once
      "reset_held": begin
        apb_write('h114, 32'h0000_0003);
        held_write('h114, 32'h0000_0005);
        apb_read('h114, 1);

        // A refused write of partition 0 that waits through reset is still refused
        held_write('h104, 32'h0000_0000);
        apb_read('h104, 1);
        held_write('h108, 32'h0000_0000);
        apb_read('h108, 1);
        read_all();
      end

      // Partition 0 refuses an empty way mask and a zero write-back quota, other
      // partitions take both, and the other quota fields of partition 0 may be zero
      "part0_floor": begin
        events_on = 1;
        apb_write('h104, 32'h0);
        apb_write('h108, 32'h0000_0000);
        apb_write('h108, 32'hff00_0000);
        apb_write('h104, 32'h1);
        apb_write('h104, way_all() + 1);
        apb_write('h108, 32'h0001_0000);
        apb_write('h108, 32'h0000_0000);
        apb_write('h104, 32'h0);
        if (NUM_PARTS > 1) begin
          apb_write('h114, 32'h0);
          apb_write('h118, 32'h0);
        end
        repeat (300) begin
          automatic int unsigned a = 'h100 + 16 * $urandom_range(NUM_PARTS - 1) + 4 * $urandom_range(1, 2);
          automatic int unsigned d = $urandom_range(1) ? $urandom & 32'h0000_ffff : $urandom & 32'hff00_ffff;
          apb_write(a, d);
          apb_read(a);
        end
        events_on = 0;
        read_all();
      end

      default: $fatal(1, "unknown test %s", test);
    endcase

    $display("PASS %s", test);
    $finish;
  end

endmodule
