// Subchannel slice testbench with background sequences

module tb_hf_subch;
  import hf_pkg::*;
  import hf_sched_tb_pkg::*;

  localparam hf_cfg_t Cfg = HF_CFG_DEFAULT;
  localparam int Hosts = int'(Cfg.NumHosts);
  localparam int Entries = int'(Cfg.TrkEntries);
  localparam int WrCtx = int'(Cfg.WrCtx);
  localparam int RdCtx = int'(Cfg.RdCtx);
  localparam int unsigned Seed = 23;
  localparam int MaxReports = 30;
  localparam int WatchdogCycles = 400000;

  // Bounded progress of a background request on a line under a read storm.
  // It must issue at most IssueSlack cycles after the last earlier read of
  // its line has returned its data (the scheduler's 16-cycle bound, the
  // fast check and the AR queue), and complete within DoneBound cycles.
  localparam int IssueSlack = 32;
  localparam int StormRdLatMax = 60;
  localparam int StormWrLatMax = 30;
  localparam int DoneBound = 2 * StormRdLatMax + StormWrLatMax + 200;

  typedef logic [HF_SUB_LINE_W-1:0] line_t;
  typedef logic [HF_DATA_W-1:0] data_t;
  typedef logic [HF_CHECK_W-1:0] user_t;

  // Logical content of a line
  typedef struct {
    data_t data;
    logic  poison;
  } lval_t;

  typedef struct {
    int                   host;
    hf_opcode_e           op;
    line_t                line;
    logic [HF_TAG_W-1:0]  tag;
    int                   entry;
    logic                 poison;
    data_t                data;
    logic [HF_MASK_W-1:0] mask;
    lval_t                want;
    bit                   racy;
    int                   create_cycle;
    // Done marks and drops seen for the request, and whether its host retired it
    int                   ends;
    bit                   dropped;
    bit                   retiring;
  } req_t;

  // A stored line as written, and what it reads as
  typedef struct {
    int              cycle;
    int              wctx;
    bit              err;
    bit              readable;
    hf_layout_mode_e mode;
    lval_t           value;
  } land_t;

  typedef struct {
    int due;
    int id;
  } ev_t;

  typedef struct {
    int due;
    int src;
    int entry;
  } fetch_t;

  typedef struct {
    hf_kind_e kind;
    bit       demand;
    line_t    line;
    int       accept;
    int       expect_written;
    bit       done;
  } bg_t;

  typedef struct {
    line_t line;
    logic uncorr;
    logic axi_err;
    logic failed_only;
    hf_kind_e kind;
    logic demand;
  } rec_log_t;

  // DUT connections
  logic clk;
  logic rst_n;
  hf_rt_cfg_t rt_cfg;
  hf_rank_state_t [HF_RANKS-1:0] rank;
  logic [Hosts-1:0] q_push;
  hf_desc_t [Hosts-1:0] q_desc;
  logic [Hosts-1:0] q_ready;
  logic [1:0] wb_rd_req;
  logic [1:0][HF_ENTRY_W-1:0] wb_rd_entry;
  logic [1:0] wb_rd_gnt;
  logic wb_rd_valid;
  logic wb_rd_src;
  data_t wb_rd_data;
  logic [HF_MASK_W-1:0] wb_rd_mask;
  logic [Hosts-1:0] host_retire;
  logic [1:0] done_valid;
  logic [1:0][HF_ENTRY_W-1:0] done_entry;
  logic [1:0][HF_HOST_W-1:0] done_host;
  logic drop_valid;
  logic [HF_ENTRY_W-1:0] drop_entry;
  logic [HF_HOST_W-1:0] drop_host;
  logic [Hosts-1:0] sw_req;
  logic sw_gnt_valid;
  logic [HF_HOST_W-1:0] sw_gnt_host;
  logic sw_rsp_valid;
  hf_int_rsp_t sw_rsp;
  logic aw_valid;
  hf_axi_ax_t aw;
  logic aw_ready;
  logic w_valid;
  hf_axi_w_t w;
  logic w_ready;
  logic b_valid;
  hf_axi_b_t b;
  logic b_ready;
  logic ar_valid;
  hf_axi_ax_t ar;
  logic ar_ready;
  logic r_valid;
  hf_axi_r_t r;
  logic r_ready;
  logic rec_valid;
  hf_corr_rec_t rec;
  logic wr_err_valid;
  logic [HF_HOST_W-1:0] wr_err_host;
  logic inj_fired;
  logic bg_valid;
  hf_bg_req_t bg;
  logic bg_ready;
  logic bg_done_valid;
  hf_bg_done_t bg_done;
  logic bg_unlock_valid;
  logic [HF_WCTX_W-1:0] bg_unlock_wctx;

  hf_subch #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .rt_cfg_i         (rt_cfg),
      .rank_i           (rank),
      .q_push_i         (q_push),
      .q_desc_i         (q_desc),
      .q_ready_o        (q_ready),
      .host_retire_i    (host_retire),
      .host_drain_i     ('0),
      .host_open_i      ('1),
      .wb_rd_req_o      (wb_rd_req),
      .wb_rd_entry_o    (wb_rd_entry),
      .wb_rd_gnt_i      (wb_rd_gnt),
      .wb_rd_valid_i    (wb_rd_valid),
      .wb_rd_src_i      (wb_rd_src),
      .wb_rd_data_i     (wb_rd_data),
      .wb_rd_mask_i     (wb_rd_mask),
      .done_valid_o     (done_valid),
      .done_entry_o     (done_entry),
      .done_host_o      (done_host),
      .drop_valid_o     (drop_valid),
      .drop_entry_o     (drop_entry),
      .drop_host_o      (drop_host),
      .sw_req_o         (sw_req),
      .sw_gnt_valid_i   (sw_gnt_valid),
      .sw_gnt_host_i    (sw_gnt_host),
      .sw_rsp_valid_o   (sw_rsp_valid),
      .sw_rsp_o         (sw_rsp),
      .axi_aw_valid_o   (aw_valid),
      .axi_aw_o         (aw),
      .axi_aw_ready_i   (aw_ready),
      .axi_w_valid_o    (w_valid),
      .axi_w_o          (w),
      .axi_w_ready_i    (w_ready),
      .axi_b_valid_i    (b_valid),
      .axi_b_i          (b),
      .axi_b_ready_o    (b_ready),
      .axi_ar_valid_o   (ar_valid),
      .axi_ar_o         (ar),
      .axi_ar_ready_i   (ar_ready),
      .axi_r_valid_i    (r_valid),
      .axi_r_i          (r),
      .axi_r_ready_o    (r_ready),
      .rec_valid_o      (rec_valid),
      .rec_o            (rec),
      .wr_err_valid_o   (wr_err_valid),
      .wr_err_host_o    (wr_err_host),
      .inj_hit_i        (1'b0),
      .inj_fired_o      (inj_fired),
      .bg_valid_i       (bg_valid),
      .bg_i             (bg),
      .bg_ready_o       (bg_ready),
      .bg_done_valid_o  (bg_done_valid),
      .bg_done_o        (bg_done),
      .bg_unlock_valid_i(bg_unlock_valid),
      .bg_unlock_wctx_i (bg_unlock_wctx)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Scoreboard
  int cycle;
  int passed;
  int failed;
  int scen_failed;
  string scen_name;
  bit env_on;
  int reset_left;

  // Hosts
  req_t reqs[int];
  int next_id;
  int pend_q[Hosts][$];
  int entry_id[Entries];
  int free_entries[$];
  logic [HF_TAG_W-1:0] next_tag[Hosts];
  lval_t lmodel[line_t];
  lval_t history[line_t][$];
  int responses;
  int open_reqs;

  // Write buffer
  data_t wb_data[Entries];
  logic [HF_MASK_W-1:0] wb_mask[Entries];
  fetch_t fetch_q[$];

  // Memory
  data_t phys_data[line_t];
  user_t phys_user[line_t];
  data_t stuck_data[line_t];
  user_t stuck_user[line_t];
  int noise_dev[HF_RANKS];
  bit rerr_once[line_t];
  bit berr_once[line_t];
  int slow_b[line_t];
  land_t lands[line_t][$];
  line_t ar_line[RdCtx];
  int ar_cycle[RdCtx];
  ev_t r_due[$];
  ev_t b_due[$];
  logic [1:0] b_resp[WrCtx];
  int aw_q[$];
  hf_axi_w_t w_q[$];
  line_t aw_line[WrCtx];
  bit r_active;
  int r_ctx;
  int rd_lat_min;
  int rd_lat_max;
  int wr_lat_min;
  int wr_lat_max;
  int pct_ar;
  int pct_aw;
  int pct_w;
  int pct_gnt;
  int pct_sw;

  // Line monitors
  int ar_log[line_t][$];
  int r_log[line_t][$];
  bit held[line_t];
  bit expect_poison_wb[line_t];

  // Background requests
  bg_t bgs[$];
  int bg_queue[$];
  bit bg_active;
  int bg_cur;
  int bg_limit;
  int bg_open;
  ev_t unlock_q[$];
  rec_log_t rec_log[$];
  int bg_written;
  int bg_skipped;
  int bg_errors;

  // Sparing engine model
  line_t spare_lines[$];
  bit spare_ok[$];
  int spare_wctx[$];
  int spare_mark;
  int spare_rank;
  int spare_issue_next;
  int spare_hold_line;
  int spare_held_cycles;
  int spare_bound;

  // Read storm feed
  int storm_readers;
  line_t storm_line;

  // Hosts the switch never grants, and the done marks and drops seen per host
  bit no_grant[Hosts];
  int done_marks[Hosts];
  int drop_marks[Hosts];

  function automatic int rnd(int lo, int hi);
    if (hi <= lo) return lo;
    return lo + int'($urandom % unsigned'(hi - lo + 1));
  endfunction

  function automatic bit chance(int pct);
    return int'($urandom % 100) < pct;
  endfunction

  function automatic void fail(string msg);
    failed++;
    scen_failed++;
    if (failed <= MaxReports) $display("subch: FAIL [%s] cycle %0d: %s", scen_name, cycle, msg);
  endfunction

  function automatic void check(bit cond, string msg);
    if (cond) passed++;
    else fail(msg);
  endfunction

  function automatic data_t rand_line();
    data_t value;
    for (int word = 0; word < HF_DATA_W / 32; word++) value[32*word+:32] = $urandom;
    return value;
  endfunction

  function automatic line_t make_line(int rank_idx, int offset);
    return {HF_RANK_W'(rank_idx), HF_RANK_LINE_W'(offset)};
  endfunction

  function automatic hf_layout_t layout_of(line_t line);
    return expected_layout(rank[line[HF_SUB_LINE_W-1-:HF_RANK_W]], line, Cfg.SpareInFlight);
  endfunction

  // Codeword bytes of one device, as a mask over data and check bytes
  function automatic void device_mask(int dev, output data_t dmask, output user_t umask);
    dmask = '0;
    umask = '0;
    if (dev < 8) dmask[64*dev+:64] = '1;
    else umask[64*(dev-8)+:64] = '1;
  endfunction

  // Read a stored line into its logical value under a layout
  function automatic bit decode_stored(data_t data, user_t user, hf_layout_t layout,
                                       output lval_t value);
    value.data   = data;
    value.poison = 1'b0;
    if (user == expected_user(data, 1'b0, layout)) return 1'b1;
    value.poison = 1'b1;
    return user == expected_user(data, 1'b1, layout);
  endfunction

  // Store a line directly, with stored corruption of some devices
  function automatic void preload(line_t line, lval_t value, int corrupt_devs[$], bit readable);
    land_t land;
    data_t dmask;
    user_t umask;
    phys_data[line] = value.data;
    phys_user[line] = expected_user(value.data, value.poison, layout_of(line));
    foreach (corrupt_devs[idx]) begin
      device_mask(corrupt_devs[idx], dmask, umask);
      phys_data[line] ^= rand_line() & dmask;
      phys_user[line] ^= {$urandom, $urandom, $urandom, $urandom} & umask;
    end
    land = '{
        cycle: cycle,
        wctx: -1,
        err: 1'b0,
        readable: readable,
        mode: layout_of(line).mode,
        value: value
    };
    lands[line].delete();
    lands[line].push_back(land);
    lmodel[line] = value;
    history[line].delete();
    history[line].push_back(value);
  endfunction

  // Host requests

  function automatic int create(int host, hf_opcode_e op, line_t line, bit racy = 1'b0);
    req_t req;
    lval_t old;
    int id;
    if (free_entries.size() == 0) begin
      fail("testbench ran out of entries");
      return -1;
    end
    id = next_id++;
    req.host = host;
    req.op = op;
    req.line = line;
    req.tag = next_tag[host]++;
    req.entry = free_entries.pop_front();
    req.poison = 1'b0;
    req.data = rand_line();
    req.mask = (op == HF_OP_WR_PTL) ? {$urandom, $urandom} : '1;
    req.racy = racy;
    req.create_cycle = cycle;
    req.ends = 0;
    req.dropped = 1'b0;
    req.retiring = 1'b0;
    old = lmodel.exists(line) ? lmodel[line] : '{data: '0, poison: 1'b0};
    req.want = old;
    if (op == HF_OP_WR) begin
      lmodel[line] = '{data: req.data, poison: req.poison};
      history[line].push_back(lmodel[line]);
    end else if (op == HF_OP_WR_PTL) begin
      lval_t merged;
      merged.poison = old.poison || req.poison;
      for (int idx = 0; idx < HF_MASK_W; idx++) begin
        merged.data[8*idx+:8] = req.mask[idx] ? req.data[8*idx+:8] : old.data[8*idx+:8];
      end
      lmodel[line] = merged;
      history[line].push_back(merged);
    end
    wb_data[req.entry] = req.data;
    wb_mask[req.entry] = req.mask;
    entry_id[req.entry] = id;
    reqs[id] = req;
    pend_q[host].push_back(id);
    open_reqs++;
    return id;
  endfunction

  // Reads and read responses compare with the model, poisoned lines by their flag only
  function automatic bit same_value(lval_t got, lval_t want);
    if (got.poison != want.poison) return 1'b0;
    return got.poison || got.data == want.data;
  endfunction

  // Count the end of one request: a done mark of the kind its opcode needs, or a drop
  function automatic void take_end(int entry, int host, string what, bit read, bit drop);
    int id;
    id = entry_id[entry];
    if (id < 0 || !reqs.exists(id)) begin
      fail($sformatf("%s for entry %0d with no request", what, entry));
      return;
    end
    check(reqs[id].host == host, $sformatf(
          "%s of request %0d names host %0d, not %0d", what, id, host, reqs[id].host));
    if (!drop) begin
      check((reqs[id].op == HF_OP_RD) == read, $sformatf(
            "%s for request %0d of opcode %0d", what, id, reqs[id].op));
    end
    reqs[id].ends++;
    if (drop) begin
      reqs[id].dropped = 1'b1;
      drop_marks[host]++;
    end else begin
      done_marks[host]++;
    end
  endfunction

  function automatic void take_ends();
    if (done_valid[0])
      take_end(int'(done_entry[0]), int'(done_host[0]), "read done mark", 1'b1, 1'b0);
    if (done_valid[1]) begin
      take_end(int'(done_entry[1]), int'(done_host[1]), "write done mark", 1'b0, 1'b0);
    end
    if (drop_valid) take_end(int'(drop_entry), int'(drop_host), "drop", 1'b0, 1'b1);
  endfunction

  function automatic void take_response();
    int id;
    req_t req;
    lval_t got;
    if (!sw_rsp_valid) return;
    id = entry_id[sw_rsp.entry];
    if (id < 0 || !reqs.exists(id)) begin
      fail($sformatf("response for unknown entry %0d", sw_rsp.entry));
      return;
    end
    req = reqs[id];
    check(int'(sw_rsp.host) == req.host && sw_rsp.tag == req.tag && sw_rsp.status == HF_ST_OK,
          $sformatf("response fields of request %0d", id));
    check(req.ends == 1, $sformatf(
          "request %0d of host %0d answered after %0d done marks and drops", id, req.host, req.ends
          ));
    if (req.op == HF_OP_RD) begin
      check(sw_rsp.kind == HF_RSP_DATA, "read answered with a completion");
      got = '{data: sw_rsp.data, poison: sw_rsp.poison};
      // A retiring host's read may skip the corrector or never be issued, and its port drops
      // the response
      if (req.retiring) begin
        check(!req.dropped || (sw_rsp.data == '0 && !sw_rsp.poison),
              "removed read answered with data");
      end else if (req.racy) begin
        bit found;
        found = 1'b0;
        foreach (history[req.line][idx]) if (same_value(got, history[req.line][idx])) found = 1'b1;
        check(found, $sformatf(
              "host %0d read of line %h returned a value never written", req.host, req.line));
      end else begin
        check(same_value(got, req.want), $sformatf(
              "host %0d read of line %h: poison %0d, expected poison %0d%s",
              req.host,
              req.line,
              got.poison,
              req.want.poison,
              got.data == req.want.data ? "" : ", wrong data"
              ));
      end
    end else begin
      check(sw_rsp.kind == HF_RSP_CPL, "write answered with data");
    end
    entry_id[req.entry] = -1;
    free_entries.push_back(req.entry);
    reqs.delete(id);
    responses++;
    open_reqs--;
  endfunction

  // Memory model

  // Apply read faults: stuck bits of the line and the noise of a dead device
  function automatic void read_line(line_t line, output data_t data, output user_t user);
    int noise;
    data_t dmask;
    user_t umask;
    data = phys_data.exists(line) ? phys_data[line] : '0;
    user = phys_user.exists(line) ? phys_user[line] : rs_check('0);
    if (stuck_data.exists(line)) data ^= stuck_data[line];
    if (stuck_user.exists(line)) user ^= stuck_user[line];
    noise = noise_dev[line[HF_SUB_LINE_W-1-:HF_RANK_W]];
    if (noise >= 0) begin
      device_mask(noise, dmask, umask);
      data ^= rand_line() & dmask;
      user ^= {$urandom, $urandom, $urandom, $urandom} & umask;
    end
  endfunction

  // Store a write and log what it holds, in the line's layout or the spared one
  function automatic void land_write(int ctx, hf_axi_w_t beat);
    line_t line;
    land_t land;
    bit readable;
    int latency;
    hf_layout_t layout;
    hf_rank_state_t state;
    line = aw_line[ctx];
    land.cycle = cycle;
    land.wctx = ctx;
    land.err = berr_once.exists(line) && berr_once[line];
    layout = layout_of(line);
    readable = decode_stored(beat.data, beat.user, layout, land.value);
    state = rank[line[HF_SUB_LINE_W-1-:HF_RANK_W]];
    if (!readable && state.failed) begin
      layout.mode = HF_LAYOUT_SPARED;
      layout.dev = state.dev;
      readable = decode_stored(beat.data, beat.user, layout, land.value);
    end
    land.readable = readable;
    land.mode = layout.mode;
    check(readable, $sformatf("write of line %h is not a codeword", line));
    check(beat.strb == '1 && beat.last, "WSTRB or WLAST");
    if (land.err) begin
      berr_once[line] = 1'b0;
    end else begin
      phys_data[line] = beat.data;
      phys_user[line] = beat.user;
    end
    lands[line].push_back(land);
    b_resp[ctx] = land.err ? HF_AXI_SLVERR : HF_AXI_OKAY;
    latency = slow_b.exists(line) ? slow_b[line] : rnd(wr_lat_min, wr_lat_max);
    b_due.push_back('{due: cycle + latency, id: ctx});
  endfunction

  function automatic bit take_due(ref ev_t list[$], output int id);
    int picks[$];
    foreach (list[idx]) if (list[idx].due <= cycle) picks.push_back(idx);
    if (picks.size() == 0) return 1'b0;
    begin
      int pick;
      pick = picks[rnd(0, picks.size()-1)];
      id   = list[pick].id;
      list.delete(pick);
    end
    return 1'b1;
  endfunction

  function automatic void drive_axi();
    int id;
    ar_ready = chance(pct_ar);
    aw_ready = chance(pct_aw);
    w_ready  = chance(pct_w);

    // Return read data in any order, holding a beat until it is taken
    if (!r_active && take_due(r_due, id)) begin
      data_t data;
      user_t user;
      line_t line;
      line = ar_line[id];
      read_line(line, data, user);
      r_active = 1'b1;
      r_ctx = id;
      r = '0;
      r.id = HF_AXI_ID_W'(id);
      r.data = data;
      r.user = user;
      r.last = 1'b1;
      r.resp = HF_AXI_OKAY;
      if (rerr_once.exists(line) && rerr_once[line]) begin
        r.resp = HF_AXI_SLVERR;
        rerr_once[line] = 1'b0;
      end
    end
    r_valid = r_active;

    // Answer writes in any order
    b_valid = 1'b0;
    b = '0;
    if (take_due(b_due, id)) begin
      b_valid = 1'b1;
      b.id = HF_AXI_ID_W'(id);
      b.resp = b_resp[id];
    end
  endfunction

  function automatic void observe_axi();
    if (ar_valid && ar_ready) begin
      int ctx;
      line_t line;
      ctx  = int'(ar.id[HF_RCTX_W-1:0]);
      line = ar.addr[HF_AXI_ADDR_W-1:6];
      check(ar.id[HF_AXI_ID_W-1:HF_RCTX_W] == '0 && ar.len == 0 && ar.size == HF_AXI_SIZE_64B,
            "AR fields");
      check(!(held.exists(line) && held[line]), $sformatf("read of line %h while it is locked", line
            ));
      ar_line[ctx]  = line;
      ar_cycle[ctx] = cycle;
      ar_log[line].push_back(cycle);
      r_due.push_back('{due: cycle + rnd(rd_lat_min, rd_lat_max), id: ctx});
    end
    if (r_valid && r_ready) begin
      r_active = 1'b0;
      r_log[ar_line[r_ctx]].push_back(cycle);
    end
    if (aw_valid && aw_ready) begin
      int ctx;
      line_t line;
      ctx  = int'(aw.id[HF_WCTX_W-1:0]);
      line = aw.addr[HF_AXI_ADDR_W-1:6];
      check(aw.id[HF_AXI_ID_W-1:HF_WCTX_W] == '0 && aw.len == 0 && aw.size == HF_AXI_SIZE_64B,
            "AW fields");
      check(!(held.exists(line) && held[line]), $sformatf(
            "write of line %h while it is locked", line));
      aw_line[ctx] = line;
      aw_q.push_back(ctx);
    end
    if (w_valid && w_ready) w_q.push_back(w);
    while (aw_q.size() != 0 && w_q.size() != 0) land_write(aw_q.pop_front(), w_q.pop_front());
  endfunction

  // Write buffer: one read a cycle for either source, data two cycles after the grant
  function automatic void drive_wb();
    wb_rd_gnt = '0;
    if (wb_rd_req != '0 && chance(pct_gnt)) begin
      int src;
      src = (wb_rd_req == 2'b11) ? rnd(0, 1) : (wb_rd_req[1] ? 1 : 0);
      wb_rd_gnt[src] = 1'b1;
      check(entry_id[wb_rd_entry[src]] >= 0, $sformatf(
            "write buffer read of free entry %0d", wb_rd_entry[src]));
      fetch_q.push_back('{due: cycle + 2, src: src, entry: int'(wb_rd_entry[src])});
    end
    wb_rd_valid = 1'b0;
    wb_rd_src   = 1'b0;
    wb_rd_data  = '0;
    wb_rd_mask  = '0;
    if (fetch_q.size() != 0 && fetch_q[0].due == cycle) begin
      fetch_t item;
      item = fetch_q.pop_front();
      wb_rd_valid = 1'b1;
      wb_rd_src = 1'(item.src);
      wb_rd_data = wb_data[item.entry];
      wb_rd_mask = wb_mask[item.entry];
    end
  endfunction

  // Response switch: grant one requesting host
  function automatic void drive_switch();
    int hosts[$];
    sw_gnt_valid = 1'b0;
    sw_gnt_host  = '0;
    for (int host = 0; host < Hosts; host++)
    if (sw_req[host] && !no_grant[host]) hosts.push_back(host);
    if (hosts.size() == 0 || !chance(pct_sw)) return;
    sw_gnt_valid = 1'b1;
    sw_gnt_host  = HF_HOST_W'(hosts[rnd(0, hosts.size()-1)]);
  endfunction

  function automatic void drive_hosts();
    for (int host = 0; host < Hosts; host++) begin
      q_push[host] = 1'b0;
      q_desc[host] = '0;
      if (pend_q[host].size() != 0 && q_ready[host]) begin
        req_t req;
        req = reqs[pend_q[host].pop_front()];
        q_push[host] = 1'b1;
        q_desc[host].opcode = req.op;
        q_desc[host].host = HF_HOST_W'(host);
        q_desc[host].tag = req.tag;
        q_desc[host].gen = '0;
        q_desc[host].entry = HF_ENTRY_W'(req.entry);
        q_desc[host].line = req.line;
        q_desc[host].poison = req.poison;
      end
    end
  endfunction

  // Background requests and their completions

  function automatic void queue_bg(hf_kind_e kind, line_t line, int expect_written,
                                   bit demand = 1'b0);
    bgs.push_back('{kind: kind, demand: demand, line: line, accept: -1,
                  expect_written: expect_written, done: 1'b0});
    bg_queue.push_back(bgs.size() - 1);
  endfunction

  function automatic void drive_bg();
    if (!bg_active && bg_queue.size() != 0 && bg_open < bg_limit) begin
      bg_cur = bg_queue.pop_front();
      bg_active = 1'b1;
    end
    bg_valid = bg_active;
    bg = '0;
    if (bg_active) begin
      bg.kind   = bgs[bg_cur].kind;
      bg.demand = bgs[bg_cur].demand;
      bg.line   = bgs[bg_cur].line;
    end
    bg_unlock_valid = 1'b0;
    bg_unlock_wctx  = '0;
    if (unlock_q.size() != 0 && unlock_q[0].due <= cycle) begin
      ev_t item;
      item = unlock_q.pop_front();
      bg_unlock_valid = 1'b1;
      bg_unlock_wctx = HF_WCTX_W'(item.id);
      foreach (held[line]) begin
        if (held[line] && aw_line[item.id] == line) held[line] = 1'b0;
      end
    end
  endfunction

  // Check a background write-back against the line it read
  function automatic void check_write_back(line_t line, int ctx, hf_kind_e kind);
    int wb_idx;
    int prev_idx;
    land_t wb_land;
    land_t prev;
    wb_idx = -1;
    foreach (lands[line][idx]) if (lands[line][idx].wctx == ctx) wb_idx = idx;
    if (wb_idx < 0) begin
      fail($sformatf("no write-back of line %h by context %0d", line, ctx));
      return;
    end
    wb_land  = lands[line][wb_idx];
    prev_idx = -1;
    for (int idx = 0; idx < wb_idx; idx++) if (!lands[line][idx].err) prev_idx = idx;
    if (prev_idx < 0) begin
      fail($sformatf("write-back of line %h with nothing stored before it", line));
      return;
    end
    prev = lands[line][prev_idx];

    // A sparing write-back takes the spared layout of a failed rank, a scrub its read layout
    if (kind == HF_KIND_SPARE && rank[line[HF_SUB_LINE_W-1-:HF_RANK_W]].failed) begin
      check(wb_land.mode == HF_LAYOUT_SPARED, $sformatf(
            "sparing write-back of line %h in %s", line, wb_land.mode.name()));
    end else begin
      check(wb_land.mode == layout_of(line).mode, $sformatf(
            "scrub write-back of line %h in %s", line, wb_land.mode.name()));
    end
    if (prev.value.poison || !prev.readable || (expect_poison_wb.exists(
            line
        ) && expect_poison_wb[line])) begin
      check(wb_land.value.poison, $sformatf(
            "%s write-back of unreadable line %h not poisoned", kind.name(), line));
    end else begin
      check(!wb_land.value.poison && wb_land.value.data == prev.value.data, $sformatf(
            "%s write-back of line %h differs from the line stored before it (a landed write lost)",
            kind.name(),
            line
            ));
    end
  endfunction

  function automatic void take_bg();
    if (bg_valid && bg_ready) begin
      bgs[bg_cur].accept = cycle;
      bg_active = 1'b0;
      bg_open++;
    end
    if (rec_valid) begin
      rec_log.push_back('{line: rec.line, uncorr: rec.uncorr, axi_err: rec.axi_err,
                        failed_only: rec.failed_only, kind: rec.kind, demand: rec.demand});
      check(!rec.demand || rec.kind == HF_KIND_SCRUB, "demand flag on a record of no scrub");
    end
    if (bg_done_valid) begin
      int pick;
      pick = -1;
      foreach (bgs[idx]) begin
        if (pick < 0 && bgs[idx].accept >= 0 && !bgs[idx].done && bgs[idx].kind == bg_done.kind &&
            bgs[idx].line == bg_done.line) begin
          pick = idx;
        end
      end
      if (pick < 0) begin
        fail($sformatf("background completion of line %h with no open request", bg_done.line));
        return;
      end
      bgs[pick].done = 1'b1;
      bg_open--;
      // A scrub dropped at a sparing lock took no context and reports context 0
      if (bg_done.written) begin
        check(int'(bg_done.wctx) >= WrCtx - int'(Cfg.WrCtxRsv), $sformatf(
              "background write-back in host write context %0d", bg_done.wctx));
      end
      if (bgs[pick].expect_written >= 0) begin
        check(bg_done.written == 1'(bgs[pick].expect_written), $sformatf(
              "%s of line %h written %0d, expected %0d",
              bg_done.kind.name(),
              bg_done.line,
              bg_done.written,
              bgs[pick].expect_written
              ));
      end
      if (bg_done.written) begin
        bg_written++;
        check(aw_line[bg_done.wctx] == bg_done.line, "completion names another context");
        check(bg_done.err == (b_resp[bg_done.wctx] != HF_AXI_OKAY), "completion error flag");
        if (bg_done.err) bg_errors++;
        else check_write_back(bg_done.line, int'(bg_done.wctx), bg_done.kind);
      end else begin
        bg_skipped++;
        check(!bg_done.err, "error flag on a line that was not written");
      end
      if (bg_done.kind == HF_KIND_SPARE) spare_done(pick, bg_done);
    end
  endfunction

  // Sparing engine model: release in line order behind the watermark, retry errors
  function automatic void spare_done(int pick, hf_bg_done_t done);
    int idx;
    idx = -1;
    foreach (spare_lines[i]) if (spare_lines[i] == done.line) idx = i;
    if (idx < 0) begin
      // A one-off sparing line outside the engine's run moves the watermark past it and
      // is released
      hf_rank_state_t state;
      state = rank[done.line[HF_SUB_LINE_W-1-:HF_RANK_W]];
      if (state.failed && !done.err && done.line[HF_RANK_LINE_W-1:0] >= state.watermark) begin
        rank[done.line[HF_SUB_LINE_W-1-:HF_RANK_W]].watermark = done.line[HF_RANK_LINE_W-1:0] + 1'b1;
      end
      unlock_q.push_back('{due: cycle + 1, id: int'(done.wctx)});
      return;
    end
    check(done.written, "sparing line not written");
    if (done.err) begin
      unlock_q.push_back('{due: cycle + 1, id: int'(done.wctx)});
      bgs.push_back('{kind: HF_KIND_SPARE, demand: 1'b0, line: done.line, accept: -1,
                    expect_written: 1, done: 1'b0});
      bg_queue.push_front(bgs.size() - 1);
      return;
    end
    held[done.line] = 1'b1;
    spare_ok[idx]   = 1'b1;
    spare_wctx[idx] = int'(done.wctx);
  endfunction

  // Advance the watermark over completed lines, then release their locks. Lines
  // are issued in order within a window of SpareInFlight lines from the watermark.
  function automatic void spare_advance();
    if (spare_lines.size() == 0) return;
    while (spare_issue_next < spare_lines.size() &&
           spare_issue_next < spare_mark + int'(Cfg.SpareInFlight)) begin
      queue_bg(HF_KIND_SPARE, spare_lines[spare_issue_next], 1);
      spare_issue_next++;
    end
    while (spare_mark < spare_lines.size() && spare_ok[spare_mark]) begin
      if (spare_mark == spare_hold_line && spare_held_cycles < spare_bound) break;
      rank[spare_rank].watermark = HF_RANK_LINE_W'(spare_lines[spare_mark]) + 1'b1;
      unlock_q.push_back('{due: cycle + 1, id: spare_wctx[spare_mark]});
      spare_mark++;
    end
    if (spare_hold_line >= 0 && spare_ok[spare_hold_line] && spare_mark <= spare_hold_line) begin
      spare_held_cycles++;
    end
  endfunction

  // One cycle of the environment
  task automatic env_cycle();
    cycle++;
    if (cycle > WatchdogCycles) begin
      $display("subch: FAIL watchdog in %s", scen_name);
      $display("subch: %0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog");
    end
    spare_advance();
    for (int host = 0; host < storm_readers; host++) begin
      if (pend_q[host].size() < 4) void'(create(host, HF_OP_RD, storm_line));
    end
    drive_hosts();
    drive_bg();
    drive_wb();
    drive_axi();
    drive_switch();
    #1;
    check(!inj_fired, "injection fired without a hit");
    check(b_ready, "B not ready");
    observe_axi();
    take_ends();
    take_response();
    take_bg();
    if (wr_err_valid) fail("write error report without an error response to a host write");
  endtask

  always @(negedge clk) begin
    if (!rst_n) begin
      check(q_ready == '0 && !bg_ready && !ar_valid && !aw_valid && !w_valid && wb_rd_req == '0,
            "a port is open during reset");
    end
    if (reset_left > 0) begin
      reset_left--;
      if (reset_left == 0) begin
        rst_n  = 1'b1;
        env_on = 1'b1;
      end
    end
    if (env_on) env_cycle();
  end

  // Scenario control

  function automatic void clear_model();
    reqs.delete();
    for (int host = 0; host < Hosts; host++) pend_q[host].delete();
    free_entries.delete();
    for (int entry = 0; entry < Entries; entry++) begin
      entry_id[entry] = -1;
      free_entries.push_back(entry);
    end
    lmodel.delete();
    history.delete();
    fetch_q.delete();
    phys_data.delete();
    phys_user.delete();
    stuck_data.delete();
    stuck_user.delete();
    rerr_once.delete();
    berr_once.delete();
    slow_b.delete();
    lands.delete();
    r_due.delete();
    b_due.delete();
    aw_q.delete();
    w_q.delete();
    r_active = 1'b0;
    ar_log.delete();
    r_log.delete();
    held.delete();
    expect_poison_wb.delete();
    bgs.delete();
    bg_queue.delete();
    bg_active = 1'b0;
    bg_open   = 0;
    unlock_q.delete();
    rec_log.delete();
    spare_lines.delete();
    spare_ok.delete();
    spare_wctx.delete();
    spare_mark = 0;
    spare_issue_next = 0;
    spare_hold_line = -1;
    spare_held_cycles = 0;
    open_reqs = 0;
    storm_readers = 0;
    for (int host = 0; host < Hosts; host++) begin
      no_grant[host]   = 1'b0;
      done_marks[host] = 0;
      drop_marks[host] = 0;
    end
  endfunction

  function automatic void drive_idle();
    q_push = '0;
    q_desc = '0;
    host_retire = '0;
    wb_rd_gnt = '0;
    wb_rd_valid = 1'b0;
    wb_rd_src = 1'b0;
    wb_rd_data = '0;
    wb_rd_mask = '0;
    sw_gnt_valid = 1'b0;
    sw_gnt_host = '0;
    ar_ready = 1'b0;
    aw_ready = 1'b0;
    w_ready = 1'b0;
    r_valid = 1'b0;
    r = '0;
    b_valid = 1'b0;
    b = '0;
    bg_valid = 1'b0;
    bg = '0;
    bg_unlock_valid = 1'b0;
    bg_unlock_wctx = '0;
  endfunction

  task automatic start_scenario(string name);
    scen_name = name;
    scen_failed = 0;
    bg_written = 0;
    bg_skipped = 0;
    bg_errors = 0;
    rt_cfg = hf_default_rt_cfg(Cfg);
    rd_lat_min = 5;
    rd_lat_max = 40;
    wr_lat_min = 2;
    wr_lat_max = 30;
    pct_ar = 85;
    pct_aw = 85;
    pct_w = 85;
    pct_gnt = 80;
    pct_sw = 80;
    bg_limit = int'(Cfg.WrCtxRsv);
    for (int rank_idx = 0; rank_idx < HF_RANKS; rank_idx++) noise_dev[rank_idx] = -1;
    @(posedge clk);
    env_on = 1'b0;
    rst_n  = 1'b0;
    drive_idle();
    clear_model();
    reset_left = 4;
    $display("subch: %s", name);
  endtask

  task automatic wait_running();
    wait (env_on);
  endtask

  // Run until every host request and background request has finished
  task automatic drain(int limit);
    int start;
    bit busy;
    start = cycle;
    do begin
      @(posedge clk);
      busy = open_reqs != 0 || bg_queue.size() != 0 || bg_active || bg_open != 0 ||
             unlock_q.size() != 0;
    end while (busy && cycle - start < limit);
    check(!busy, $sformatf(
          "%s did not drain in %0d cycles (%0d requests, %0d background open)",
          scen_name,
          limit,
          open_reqs,
          bg_open
          ));
    repeat (20) @(posedge clk);
    check(u_dut.mon_entry_q == '0, $sformatf(
          "%s left %0d tracker entries in flight with no done mark or drop",
          scen_name,
          $countones(
              u_dut.mon_entry_q
          )
          ));
  endtask

  task automatic finish_scenario();
    $display("subch: %s done, %0d written back, %0d not written, %0d write errors, %0d failures",
             scen_name, bg_written, bg_skipped, bg_errors, scen_failed);
  endtask

  function automatic int count_recs(line_t line, hf_kind_e kind, bit uncorr, bit axi_err,
                                    bit failed_only, bit demand = 1'b0);
    int count;
    count = 0;
    foreach (rec_log[idx]) begin
      if (rec_log[idx].line == line && rec_log[idx].kind == kind && rec_log[idx].uncorr == uncorr &&
          rec_log[idx].axi_err == axi_err && rec_log[idx].failed_only == failed_only &&
          rec_log[idx].demand == demand) begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic int count_line_recs(line_t line);
    int count;
    count = 0;
    foreach (rec_log[idx]) if (rec_log[idx].line == line) count++;
    return count;
  endfunction

  // Check what is stored against a logical value in a layout
  function automatic void check_stored(line_t line, lval_t value, hf_layout_t layout, string what);
    lval_t got;
    bit ok;
    ok = decode_stored(phys_data[line], phys_user[line], layout, got);
    check(ok && same_value(got, value), $sformatf(
          "%s: line %h stored as poison %0d (codeword %0d)", what, line, got.poison, ok));
  endfunction

  // Scrub of a clean, corrected, uncorrectable, AXI error, poisoned and failed-group line
  task automatic run_scrub_kinds();
    line_t l_clean;
    line_t l_corr;
    line_t l_corr_err;
    line_t l_uncorr;
    line_t l_axi;
    line_t l_poison;
    line_t l_failed;
    line_t l_degraded;
    lval_t value;
    int none[$];
    int one[$];
    int three[$];
    int failed_dev[$];
    start_scenario("scrub_kinds");
    rank = '0;
    rank[1].failed = 1'b1;
    rank[1].dev = 4'd3;
    wait_running();
    l_clean = make_line(0, 'h10);
    l_corr = make_line(0, 'h11);
    l_corr_err = make_line(0, 'h12);
    l_uncorr = make_line(0, 'h13);
    l_axi = make_line(0, 'h14);
    l_poison = make_line(0, 'h15);
    l_failed = make_line(1, 'h16);
    l_degraded = make_line(1, 'h17);
    one.push_back(2);
    three.push_back(1);
    three.push_back(4);
    three.push_back(6);
    failed_dev.push_back(3);
    value = '{data: rand_line(), poison: 1'b0};
    preload(l_clean, value, none, 1'b1);
    value.data = rand_line();
    preload(l_corr, value, one, 1'b1);
    value.data = rand_line();
    preload(l_corr_err, value, one, 1'b1);
    berr_once[l_corr_err] = 1'b1;
    value.data = rand_line();
    preload(l_uncorr, value, three, 1'b0);
    lmodel[l_uncorr] = '{data: '0, poison: 1'b1};
    value.data = rand_line();
    preload(l_axi, value, none, 1'b1);
    rerr_once[l_axi] = 1'b1;
    expect_poison_wb[l_axi] = 1'b1;
    lmodel[l_axi] = '{data: '0, poison: 1'b1};
    value = '{data: rand_line(), poison: 1'b1};
    preload(l_poison, value, none, 1'b1);
    value = '{data: rand_line(), poison: 1'b0};
    preload(l_failed, value, failed_dev, 1'b1);
    // The failed device and two more symbols, within the four beside the erasures
    value.data = rand_line();
    preload(l_degraded, value, failed_dev, 1'b1);
    phys_data[l_degraded][64*5+:16] ^= 16'h3c5a;

    queue_bg(HF_KIND_SCRUB, l_clean, 0);
    queue_bg(HF_KIND_SCRUB, l_corr, 1, 1'b1);
    queue_bg(HF_KIND_SCRUB, l_corr_err, 1);
    queue_bg(HF_KIND_SCRUB, l_uncorr, 1, 1'b1);
    queue_bg(HF_KIND_SCRUB, l_axi, 1, 1'b1);
    queue_bg(HF_KIND_SCRUB, l_poison, 0);
    queue_bg(HF_KIND_SCRUB, l_failed, 0);
    queue_bg(HF_KIND_SCRUB, l_degraded, 1);
    drain(3000);

    // Records of the scrub reads
    check(count_line_recs(l_clean) == 0 && count_line_recs(l_poison) == 0,
          "record for a clean or poisoned line");
    check(count_recs(l_corr, HF_KIND_SCRUB, 0, 0, 0, 1) == 1, "record of the corrected line");
    check(count_recs(l_corr_err, HF_KIND_SCRUB, 0, 0, 0) == 1, "record of the patrol line");
    check(count_recs(l_uncorr, HF_KIND_SCRUB, 1, 0, 0, 1) == 1, "record of the uncorrectable line");
    check(count_recs(l_axi, HF_KIND_SCRUB, 1, 1, 0, 1) == 1, "record of the AXI error line");
    check(count_recs(l_failed, HF_KIND_SCRUB, 0, 0, 1) == 1, "record of the failed-group line");
    check(count_recs(l_degraded, HF_KIND_SCRUB, 0, 0, 0) == 1, "record of the degraded line");

    // Stored contents after the scrub
    check_stored(l_clean, lmodel[l_clean], layout_of(l_clean), "clean line");
    check_stored(l_corr, lmodel[l_corr], layout_of(l_corr), "corrected line");
    check_stored(l_uncorr, lmodel[l_uncorr], layout_of(l_uncorr), "uncorrectable line");
    check_stored(l_axi, lmodel[l_axi], layout_of(l_axi), "AXI error line");
    check_stored(l_poison, lmodel[l_poison], layout_of(l_poison), "poisoned line");
    check_stored(l_degraded, lmodel[l_degraded], layout_of(l_degraded), "degraded line");
    check(lands[l_corr_err].size() == 2 && lands[l_corr_err][1].err,
          "write-back with an error response not seen");
    check(lands[l_failed].size() == 1, "failed-group line written back");

    // Host reads see the model
    foreach (lmodel[line]) void'(create(0, HF_OP_RD, line));
    drain(2000);
    check(bg_errors == 1 && bg_written == 5 && bg_skipped == 3, "scrub outcome counts");
    finish_scenario();
  endtask

  // Sparing of a rank with a dead device, out-of-order B, an error B and a held lock
  task automatic run_spare();
    lval_t value;
    int none[$];
    int lines;
    int host_write;
    int host_read;
    int start;
    start_scenario("spare");
    rank = '0;
    rank[2].failed = 1'b1;
    rank[2].dev = 4'd5;
    noise_dev[2] = 5;
    wr_lat_min = 2;
    wr_lat_max = 60;
    wait_running();
    lines = 24;
    spare_rank = 2;
    for (int idx = 0; idx < lines; idx++) begin
      line_t line;
      line  = make_line(2, idx);
      value = '{data: rand_line(), poison: (idx == 7)};
      preload(line, value, none, 1'b1);
      spare_lines.push_back(line);
      spare_ok.push_back(1'b0);
      spare_wctx.push_back(-1);
    end
    // Line 4 completes late and with an error, so line 5 completes early and
    // must stay locked while line 4 is issued again
    slow_b[spare_lines[4]] = 400;
    berr_once[spare_lines[4]] = 1'b1;
    berr_once[spare_lines[9]] = 1'b1;
    spare_hold_line = 5;
    spare_bound = 150;
    rank[2].watermark = '0;
    spare_issue_next = 0;

    // Touch line 5 from a host as soon as its write-back is acknowledged
    start = cycle;
    while (!(held.exists(
        spare_lines[5]
    ) && held[spare_lines[5]]) && cycle - start < 2000) begin
      @(posedge clk);
    end
    check(held.exists(spare_lines[5]) && held[spare_lines[5]], "line 5 never held its lock");
    host_write = create(3, HF_OP_WR, spare_lines[5]);
    host_read  = create(3, HF_OP_RD, spare_lines[5]);
    void'(create(4, HF_OP_RD, spare_lines[6]));

    // A scrub of the held line must not keep the port from the retry of line 4
    queue_bg(HF_KIND_SCRUB, spare_lines[5], 0);
    drain(4000);
    $display("subch: line 5 held its lock %0d cycles after its B", spare_held_cycles);
    check(spare_held_cycles >= spare_bound, "lock of line 5 released early");
    check(spare_mark == lines, "watermark did not reach the end");
    check(bg_errors == 2, "sparing error responses not reported once each");
    check(bg_skipped == 1, "scrub of the held line not ended unwritten");
    rank[2].spared = 1'b1;

    // Every line reads back through the spared layout, and is stored in it
    foreach (spare_lines[idx]) begin
      check_stored(spare_lines[idx], lmodel[spare_lines[idx]], layout_of(spare_lines[idx]),
                   "spared line");
      void'(create(idx % Hosts, HF_OP_RD, spare_lines[idx]));
    end
    drain(2000);
    finish_scenario();
  endtask

  // Scrubs of a line with a stuck device race host writes, partial writes and reads
  task automatic run_race();
    line_t hot;
    line_t quiet;
    lval_t value;
    int none[$];
    int written_before;
    start_scenario("race");
    rank = '0;
    wait_running();
    hot   = make_line(0, 'h200);
    quiet = make_line(0, 'h201);
    value = '{data: rand_line(), poison: 1'b0};
    preload(hot, value, none, 1'b1);
    value.data = rand_line();
    preload(quiet, value, none, 1'b1);
    // Device 1 of the hot line is stuck, so every scrub writes it back
    stuck_data[hot] = '0;
    stuck_data[hot][64+:16] = 16'h5a3c;
    stuck_user[hot] = '0;

    for (int round = 0; round < 60; round++) begin
      int pick;
      pick = rnd(0, 9);
      if (pick < 4) void'(create(0, HF_OP_WR, hot));
      else if (pick < 6) void'(create(0, HF_OP_WR_PTL, hot));
      else void'(create(0, HF_OP_RD, hot));
      if (chance(50)) void'(create(1, HF_OP_RD, hot, 1'b1));
      if (chance(30)) void'(create(2, HF_OP_WR, quiet));
      if (chance(40)) queue_bg(HF_KIND_SCRUB, hot, 1);
      if (chance(20)) queue_bg(HF_KIND_SCRUB, quiet, 0);
      if (chance(10)) queue_bg(HF_KIND_SPARE, hot, 1);
      repeat (rnd(0, 12)) @(posedge clk);
    end
    drain(6000);
    written_before = bg_written;

    // The last host write is what is stored and read back
    void'(create(0, HF_OP_RD, hot));
    void'(create(2, HF_OP_RD, quiet));
    drain(1000);
    check(lands[hot].size() > 20, "too few writes landed on the hot line");
    check(written_before > 10, "too few scrub write-backs raced the host writes");
    value = lmodel[hot];
    begin
      data_t data;
      user_t user;
      lval_t got;
      data = phys_data[hot];
      user = phys_user[hot];
      check(decode_stored(data, user, layout_of(hot), got) && same_value(got, value),
            "hot line does not hold the last host write");
    end
    finish_scenario();
  endtask

  // Reset with background sequences in flight, and requests in the first cycle after it
  task automatic reset_traffic(line_t hot);
    lval_t value;
    int none[$];
    value = '{data: rand_line(), poison: 1'b0};
    preload(hot, value, none, 1'b1);
    stuck_data[hot] = '0;
    stuck_data[hot][128+:8] = 8'h81;
    stuck_user[hot] = '0;
    for (int idx = 0; idx < 6; idx++) begin
      void'(create(idx % 3, HF_OP_RD, hot, 1'b1));
      void'(create(3, idx % 2 == 0 ? HF_OP_WR : HF_OP_WR_PTL, make_line(0, 'h400 + idx)));
      queue_bg(HF_KIND_SCRUB, hot, 1);
    end
  endtask

  task automatic run_reset();
    int reset_end;
    line_t hot;
    hot = make_line(0, 'h380);
    start_scenario("reset_mid");
    rank = '0;
    reset_traffic(hot);
    wait_running();
    repeat (rnd(40, 60)) @(posedge clk);
    $display("subch: reset with %0d host and %0d background requests open", open_reqs, bg_open);
    check(bg_open > 0 || bg_active, "no background request in flight at the reset");

    // Requests wait at the ports while the slice is in reset
    start_scenario("reset_after");
    reset_traffic(hot);
    wait_running();
    reset_end = cycle;
    drain(3000);
    $display("subch: first background request taken %0d cycles after reset",
             bgs[0].accept - reset_end);
    check(bgs[0].accept >= 0 && bgs[0].accept - reset_end <= 2,
          "background port closed after reset");
    finish_scenario();
  endtask

  // Hot line read storm with a scrub and a sparing request on the line
  task automatic storm_one(hf_kind_e kind, line_t hot, int readers);
    int idx;
    int accept;
    int done_cycle;
    int late_reads;
    int bg_ar;
    int last_r;
    int start;
    start_scenario($sformatf("storm_%s", kind == HF_KIND_SCRUB ? "scrub" : "spare"));
    rd_lat_min = 20;
    rd_lat_max = StormRdLatMax;
    wr_lat_min = 5;
    wr_lat_max = StormWrLatMax;
    pct_ar = 90;
    pct_sw = 100;
    wait_running();
    begin
      lval_t value;
      int none[$];
      value = '{data: rand_line(), poison: 1'b0};
      preload(hot, value, none, 1'b1);
    end

    // Keep every reader's queue full of reads of the line
    storm_line = hot;
    storm_readers = readers;
    repeat (400) @(posedge clk);
    queue_bg(kind, hot, kind == HF_KIND_SPARE ? 1 : 0);
    idx   = bgs.size() - 1;
    start = cycle;
    while (!bgs[idx].done && cycle - start < 10 * DoneBound) @(posedge clk);
    check(bgs[idx].done, "request starved by the read storm");
    accept = bgs[idx].accept;
    if (accept < 0) accept = start;
    done_cycle = cycle;
    repeat (300) @(posedge clk);
    storm_readers = 0;

    // Reads that reached AXI after the request had time to park, before it completed
    late_reads = 0;
    bg_ar = -1;
    foreach (ar_log[hot][i]) begin
      if (ar_log[hot][i] > accept + 16 && ar_log[hot][i] <= done_cycle) begin
        late_reads++;
        bg_ar = ar_log[hot][i];
      end
    end
    last_r = accept;
    foreach (r_log[hot][i]) begin
      if (r_log[hot][i] > last_r && (bg_ar < 0 || r_log[hot][i] < bg_ar)) last_r = r_log[hot][i];
    end
    $display(
        "subch: %s taken at %0d, issued at %0d (%0d after the last earlier read returned), done %0d cycles after it was taken, %0d readers",
        scen_name, accept, bg_ar, bg_ar < 0 ? 0 : bg_ar - last_r, done_cycle - accept, readers);
    check(late_reads <= 1, $sformatf("%0d host reads overtook the waiting request", late_reads - 1
          ));
    check(bg_ar < 0 || bg_ar <= last_r + IssueSlack, $sformatf(
          "request issued %0d cycles after its line drained, bound %0d", bg_ar - last_r, IssueSlack
          ));
    check(done_cycle - accept <= DoneBound, $sformatf(
          "request took %0d cycles, bound %0d", done_cycle - accept, DoneBound));
    check(r_log[hot].size() > 500, "read storm too thin");
    drain(3000);
    finish_scenario();
  endtask

  task automatic run_storm();
    rank = '0;
    storm_one(HF_KIND_SCRUB, make_line(0, 'h300), 6);
    rank = '0;
    rank[3].failed = 1'b1;
    rank[3].dev = 4'd7;
    storm_one(HF_KIND_SPARE, make_line(3, 'h301), 6);
  endtask

  function automatic int open_of(int first, int last);
    int count;
    count = 0;
    foreach (reqs[id]) if (reqs[id].host >= first && reqs[id].host <= last) count++;
    return count;
  endfunction

  // Hosts 1 to 7 each write 40 lines of their own, and the cycles until every completion
  // is back are counted
  task automatic others_write(output int cycles);
    int start;
    for (int host = 1; host < Hosts; host++) begin
      for (int idx = 0; idx < 40; idx++)
      void'(create(host, HF_OP_WR, make_line(2, host * 64 + idx)));
    end
    start = cycle;
    while (open_of(1, Hosts - 1) != 0 && cycle - start < 6000) @(posedge clk);
    cycles = cycle - start;
    check(open_of(1, Hosts - 1) == 0, "the writes of hosts 1 to 7 did not finish");
  endtask

  // Host 0 sends more writes than it may be owed and the switch grants it nothing. Its
  // contexts are freed at their B, so it must issue exactly the most it may be owed, hold
  // them all as completions and no write context, and leave the other hosts' writes within
  // a tenth of their time alone. Once granted again, it must finish.
  task automatic run_no_grant();
    localparam int Demand = 40;
    int owed_most;
    int base_cycles;
    int stalled_cycles;
    int start;
    owed_most = int'(hf_wr_ctx_host_max(Cfg));
    start_scenario("no_grant_baseline");
    rank = '0;
    wait_running();
    others_write(base_cycles);
    drain(2000);
    finish_scenario();

    start_scenario("no_grant");
    rank = '0;
    wait_running();
    no_grant[0] = 1'b1;
    for (int idx = 0; idx < Demand; idx++) void'(create(0, HF_OP_WR, make_line(1, 'h500 + idx)));
    start = cycle;
    while (done_marks[0] < owed_most && cycle - start < 2000) @(posedge clk);
    repeat (200) @(posedge clk);
    $display("subch: %s host 0 wrote %0d lines, %0d completions wait, %0d write contexts busy",
             scen_name, done_marks[0], u_dut.u_rdbuf.u_release.cpl_count[0],
             u_dut.u_sched.u_ctx.wr_count_q[0]);
    check(done_marks[0] == owed_most, $sformatf(
          "host 0 wrote %0d lines with no grants, expected %0d", done_marks[0], owed_most));
    check(int'(u_dut.u_rdbuf.u_release.cpl_count[0]) == owed_most, $sformatf(
          "completion queue of host 0 holds %0d, expected %0d",
          u_dut.u_rdbuf.u_release.cpl_count[0],
          owed_most
          ));
    check(
        u_dut.u_sched.u_ctx.wr_count_q[0] == '0 &&
          int'(u_dut.u_sched.u_ctx.wr_owed_q[0]) == owed_most,
        "scheduler counts of host 0");

    // The other hosts write beside the stalled host
    others_write(stalled_cycles);
    $display("subch: %s hosts 1 to 7 wrote 280 lines in %0d cycles, %0d alone", scen_name,
             stalled_cycles, base_cycles);
    check(done_marks[0] == owed_most, "host 0 wrote more lines with no grants");
    check(stalled_cycles * 10 <= base_cycles * 11, $sformatf(
          "hosts 1 to 7 took %0d cycles beside the stalled host, %0d alone",
          stalled_cycles,
          base_cycles
          ));

    // Grant host 0 again
    no_grant[0] = 1'b0;
    drain(6000);
    check(done_marks[0] == Demand, $sformatf("host 0 wrote %0d of %0d lines", done_marks[0], Demand
          ));
    finish_scenario();
  endtask

  // Host 0 queues reads, writes and partial writes on one line, so they wait in its queue
  // behind each other, and then retires in abort mode while hosts 1 to 3 run. Every request
  // that reached the subchannel must end in exactly one done mark or one drop before its
  // response, the queued ones in drops.
  task automatic run_retire();
    int start;
    line_t line;
    start_scenario("retire");
    rank = '0;
    wait_running();
    line = make_line(1, 'h540);
    for (int idx = 0; idx < 24; idx++) begin
      void'(create(0, idx % 3 == 0 ? HF_OP_WR : idx % 3 == 1 ? HF_OP_WR_PTL : HF_OP_RD, line));
    end
    for (int round = 0; round < 20; round++) begin
      for (int host = 1; host < 4; host++) begin
        int pick;
        pick = rnd(0, 9);
        void'(create(
            host,
            pick < 4 ? HF_OP_RD : pick < 8 ? HF_OP_WR : HF_OP_WR_PTL,
            make_line(
                3, host * 8 + rnd(0, 3))
        ));
      end
    end
    repeat (40) @(posedge clk);

    // Retire host 0, dropping the requests its port had not passed on
    host_retire[0] = 1'b1;
    foreach (pend_q[0][idx]) begin
      int id;
      id = pend_q[0][idx];
      entry_id[reqs[id].entry] = -1;
      free_entries.push_back(reqs[id].entry);
      reqs.delete(id);
      open_reqs--;
    end
    pend_q[0].delete();
    foreach (reqs[id]) if (reqs[id].host == 0) reqs[id].retiring = 1'b1;
    $display("subch: %s host 0 retires with %0d requests in the subchannel", scen_name, open_of(
             0, 0));
    start = cycle;
    while (open_of(0, 0) != 0 && cycle - start < 3000) @(posedge clk);
    host_retire[0] = 1'b0;
    $display("subch: %s host 0 ended %0d requests in done marks and %0d in drops", scen_name,
             done_marks[0], drop_marks[0]);
    check(open_of(0, 0) == 0, "host 0 requests left after its retirement");
    check(drop_marks[0] > 0 && done_marks[0] > 0, "retirement removed nothing or issued nothing");
    drain(4000);
    finish_scenario();
  endtask

  initial begin
    void'($urandom(Seed));
    rs_init();
    cycle = 0;
    passed = 0;
    failed = 0;
    next_id = 0;
    env_on = 1'b0;
    reset_left = 0;
    rst_n = 1'b0;
    rank = '0;
    rt_cfg = hf_default_rt_cfg(Cfg);
    for (int host = 0; host < Hosts; host++) next_tag[host] = '0;
    drive_idle();
    clear_model();
    @(negedge clk);

    run_scrub_kinds();
    run_spare();
    run_race();
    run_reset();
    run_storm();
    run_no_grant();
    run_retire();

    $display("subch: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "subch: failures");
    $finish;
  end

endmodule
