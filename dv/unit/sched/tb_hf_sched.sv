// Scheduler testbench

module tb_hf_sched;
  import hf_pkg::*;
  import hf_sched_tb_pkg::*;

`ifdef HF_SCHED_SMALL
  // Two hosts on 16 read and 8 write contexts, whose counts are narrower than the cap fields
  function automatic hf_cfg_t small_cfg();
    hf_cfg_t cfg;
    cfg              = HF_CFG_DEFAULT;
    cfg.NumHosts     = 2;
    cfg.RdCtx        = 16;
    cfg.WrCtx        = 8;
    cfg.RdCtxRsv     = 4;
    cfg.WrCtxRsv     = 2;
    cfg.RdCtxHostCap = 4;
    cfg.WrCtxHostCap = 2;
    return cfg;
  endfunction

  localparam hf_cfg_t Cfg = small_cfg();
`else
  localparam hf_cfg_t Cfg = HF_CFG_DEFAULT;
`endif
  localparam int Hosts = int'(Cfg.NumHosts);
  localparam int RdCtx = int'(Cfg.RdCtx);
  localparam int WrCtx = int'(Cfg.WrCtx);
  localparam int RdLimit = int'(Cfg.RdCtx - Cfg.RdCtxRsv);
  localparam int WrLimit = int'(Cfg.WrCtx - Cfg.WrCtxRsv);

  // Most contexts of a kind that one host can hold
  // Past its kept contexts a host takes one only while it holds fewer than half
  // the host part, rounded up, and it must leave the kept contexts of the others.
  function automatic int share_bound(int limit, int keep);
    int half;
    int rest;
    half = (limit + 1) / 2;
    rest = limit - (Hosts - 1) * keep;
    if (rest < half) half = rest;
    return (half > keep) ? half : keep;
  endfunction

  localparam int RdKeep = (RdLimit + Hosts) / (2 * Hosts);
  localparam int WrKeep = (WrLimit + Hosts) / (2 * Hosts);
  localparam int RdShareMax = share_bound(RdLimit, RdKeep);
  localparam int WrShareMax = share_bound(WrLimit, WrKeep);
  localparam int Entries = int'(Cfg.TrkEntries);
  localparam int unsigned Seed = 17;
  localparam int MaxReports = 20;
  localparam int WatchdogCycles = 400000;
  // Cycles from an open flag to the context records that it governs
  localparam int OpenLag = 3;
  // Due cycle of a B response held back until its host is released
  localparam int HoldDue = 32'h3fff_ffff;

  typedef enum int {
    ScenRandom,
    ScenDr3,
    ScenDr2,
    ScenWithhold,
    ScenCaps,
    ScenKeep,
    ScenPending,
    ScenWeights,
    ScenRate8,
    ScenRate1,
    ScenRetire,
    ScenInject,
    ScenWideCaps,
    ScenCapZero,
    ScenCapLower,
    ScenClosed,
    ScenOwed
  } scen_e;

  typedef struct {
    int                       host;
    hf_opcode_e               op;
    logic [HF_SUB_LINE_W-1:0] line;
    int                       entry;
    logic                     poison;
    logic [HF_TAG_W-1:0]      tag;
    logic [HF_GEN_W-1:0]      gen;
    logic [HF_DATA_W-1:0]     data;
    logic [HF_MASK_W-1:0]     mask;
    logic [HF_DATA_W-1:0]     wdata;
    hf_layout_t               layout;
    int                       rctx;
    int                       wctx;
    bit                       issued;
    bit                       fetched;
    bit                       axi_done;
    bit                       wbk_sent;
    bit                       wbk_aw;
    bit                       completed;
    bit                       b_parked;
    int                       push_cycle;
    int                       axi_cycle;
  } desc_t;

  typedef struct {
    int due;
    int id;
  } event_t;

  typedef struct {
    int                   due;
    int                   seq;
    logic [HF_DATA_W-1:0] data;
  } fetch_t;

  typedef struct {
    int      due;
    int      seq;
    hf_wbk_t wbk;
  } wbk_item_t;

  typedef struct {
    logic [HF_DATA_W-1:0]  data;
    logic [HF_CHECK_W-1:0] user;
    logic [HF_MASK_W-1:0]  strb;
    logic                  last;
  } wbeat_t;

  // DUT connections
  logic clk;
  logic rst_n;
  hf_rt_cfg_t rt_cfg;
  hf_rank_state_t [HF_RANKS-1:0] rank;
  logic [Hosts-1:0] q_push;
  hf_desc_t [Hosts-1:0] q_desc;
  logic [Hosts-1:0] q_ready;
  logic [Hosts-1:0] host_retire;
  logic [Hosts-1:0] host_drain;
  logic [Hosts-1:0] host_open;
  logic disc_valid;
  hf_desc_t disc;
  logic [Hosts-1:0] disc_ready;
  logic wb_rd_req;
  logic [HF_ENTRY_W-1:0] wb_rd_entry;
  logic wb_rd_gnt;
  logic wb_rd_valid;
  logic [HF_DATA_W-1:0] wb_rd_data;
  logic wbk_valid;
  hf_wbk_t wbk;
  logic wbk_ready;
  logic rd_issue_valid;
  logic [HF_RCTX_W-1:0] rd_issue_ctx;
  hf_rd_meta_t rd_issue_meta;
  logic wr_issue_valid;
  logic [HF_WCTX_W-1:0] wr_issue_ctx;
  hf_wr_meta_t wr_issue_meta;
  logic [HF_SUB_LINE_W-1:0] wr_issue_line;
  logic bg_ready;
  logic bg_drop_valid;
  logic [HF_SUB_LINE_W-1:0] bg_drop_line;
  logic rctx_unmatch_valid;
  logic [HF_RCTX_W-1:0] rctx_unmatch_id;
  logic rctx_free_valid;
  logic [HF_RCTX_W-1:0] rctx_free_id;
  logic wctx_unmatch_valid;
  logic [HF_WCTX_W-1:0] wctx_unmatch_id;
  logic wctx_free_valid;
  logic [HF_WCTX_W-1:0] wctx_free_id;
  logic cpl_sent_valid;
  logic [HF_HOST_W-1:0] cpl_sent_host;
  logic ar_valid;
  hf_axi_ax_t ar;
  logic ar_ready;
  logic aw_valid;
  hf_axi_ax_t aw;
  logic aw_ready;
  logic w_valid;
  hf_axi_w_t w;
  logic w_ready;
  logic inj_hit;
  logic inj_fired;
  int inj_writes;

  hf_sched #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i                  (clk),
      .rst_ni                 (rst_n),
      .rt_cfg_i               (rt_cfg),
      .rank_i                 (rank),
      .q_push_i               (q_push),
      .q_desc_i               (q_desc),
      .q_ready_o              (q_ready),
      .host_retire_i          (host_retire),
      .host_drain_i           (host_drain),
      .host_open_i            (host_open),
      .disc_valid_o           (disc_valid),
      .disc_o                 (disc),
      .disc_ready_i           (disc_ready),
      .wb_rd_req_o            (wb_rd_req),
      .wb_rd_entry_o          (wb_rd_entry),
      .wb_rd_gnt_i            (wb_rd_gnt),
      .wb_rd_valid_i          (wb_rd_valid),
      .wb_rd_data_i           (wb_rd_data),
      .wbk_valid_i            (wbk_valid),
      .wbk_i                  (wbk),
      .wbk_ready_o            (wbk_ready),
      .bg_valid_i             (1'b0),
      .bg_i                   ('0),
      .bg_ready_o             (bg_ready),
      .bg_drop_valid_o        (bg_drop_valid),
      .bg_drop_line_o         (bg_drop_line),
      .bg_drop_room_i         (1'b1),
      .rd_issue_valid_o       (rd_issue_valid),
      .rd_issue_ctx_o         (rd_issue_ctx),
      .rd_issue_meta_o        (rd_issue_meta),
      .wr_issue_valid_o       (wr_issue_valid),
      .wr_issue_ctx_o         (wr_issue_ctx),
      .wr_issue_meta_o        (wr_issue_meta),
      .wr_issue_line_o        (wr_issue_line),
      .rctx_unmatch_valid_i   (rctx_unmatch_valid),
      .rctx_unmatch_id_i      (rctx_unmatch_id),
      .rctx_free_valid_i      (rctx_free_valid),
      .rctx_free_id_i         (rctx_free_id),
      .wctx_unmatch_valid_i   (wctx_unmatch_valid),
      .wctx_unmatch_id_i      (wctx_unmatch_id),
      .wctx_bg_unmatch_valid_i(1'b0),
      .wctx_bg_unmatch_id_i   ('0),
      .wctx_held_valid_i      (1'b0),
      .wctx_held_id_i         ('0),
      .wctx_free_valid_i      (wctx_free_valid),
      .wctx_free_id_i         (wctx_free_id),
      .cpl_sent_valid_i       (cpl_sent_valid),
      .cpl_sent_host_i        (cpl_sent_host),
      .ar_valid_o             (ar_valid),
      .ar_o                   (ar),
      .ar_ready_i             (ar_ready),
      .aw_valid_o             (aw_valid),
      .aw_o                   (aw),
      .aw_ready_i             (aw_ready),
      .w_valid_o              (w_valid),
      .w_o                    (w),
      .w_ready_i              (w_ready),
      .inj_hit_i              (inj_hit),
      .inj_fired_o            (inj_fired)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Scoreboard state
  int cycle;
  int passed;
  int failed;
  int scen_failed;
  scen_e scen;
  string scen_name;

  desc_t descs[int];
  int next_seq;
  int pending_q[Hosts][$];
  int live_q[Hosts][$];
  int entry_seq[Entries];
  int free_entries[$];
  logic [HF_TAG_W-1:0] next_tag[Hosts];

  int rctx_seq[RdCtx];
  bit rctx_busy[RdCtx];
  bit rctx_match[RdCtx];
  int wctx_seq[WrCtx];
  bit wctx_busy[WrCtx];
  bit wctx_match[WrCtx];
  int rd_busy[Hosts];
  int wr_busy[Hosts];
  int rd_busy_max[Hosts];
  int wr_busy_max[Hosts];
  // Host writes from their record until their completion has left, and the
  // send times of the completions that wait, in queue order
  int wr_owed[Hosts];
  int wr_owed_max[Hosts];
  int cpl_wait[Hosts][$];
  int rd_total;
  int wr_total;
  int rd_total_max;
  int wr_total_max;
  bit rd_at_limit[Hosts];
  bit wr_at_limit[Hosts];

  // Caps of the last few cycles, because a record can follow a decision made under the
  // cap in force before a change
  int rd_cap_seen[$];
  int wr_cap_seen[$];
  int rd_cap_recent;
  int wr_cap_recent;

  // Open flags of the last OpenLag + 1 cycles, the newest last
  // The scheduler registers the flag of cycle c and decides on it in cycle
  // c + 2, and a context record follows its decision by a cycle, so a record
  // in cycle c + 3 may go beyond the kept contexts only if its host was open
  // in cycle c, the oldest flag of the window. The flag register resets
  // closed, so the window starts closed after each reset.
  logic [Hosts-1:0] open_seen[$];

  int line_lock[logic [HF_SUB_LINE_W-1:0]];
  logic [HF_DATA_W-1:0] memory[logic [HF_SUB_LINE_W-1:0]];

  event_t land_q[$];
  event_t bresp_q[$];
  event_t merge_q[$];
  event_t unmatch_r_q[$];
  event_t free_r_q[$];
  event_t unmatch_w_q[$];
  fetch_t fetch_q[$];
  wbk_item_t wbk_q[$];
  bit wbk_active;
  wbk_item_t wbk_cur;
  int aw_order[$];
  wbeat_t w_order[$];

  // Scenario knobs
  bit gen_on[Hosts];
  // A withheld host takes no responses, so its read contexts and completions
  // stay, and a host with held B responses keeps its write contexts busy
  bit withhold[Hosts];
  bit b_hold[Hosts];
  bit open_plan[Hosts];
  bit open_churn;
  int gen_budget[Hosts];
  int pct_ar_ready;
  int pct_aw_ready;
  int pct_w_ready;
  int pct_gnt;
  int land_min;
  int land_max;
  int unmatch_max;
  int free_min;
  int free_max;
  int merge_max;
  int bresp_min;
  int bresp_max;
  int cpl_min;
  int cpl_max;
  logic [HF_SUB_LINE_W-1:0] line_set[$];
  int pct_rd;
  int pct_wr;

  // Measurements
  int issue_count[Hosts];
  int axi_cmds;
  int measure_on;
  int line_readers_max;
  int closed_full_cycles;
  logic [HF_SUB_LINE_W-1:0] watch_line;

  // Retiring hosts and the heads they drop
  bit retire_plan[Hosts];
  bit drain_plan[Hosts];
  int retire_since[Hosts];
  int pct_disc_ready;
  int discarded[Hosts];
  int discarded_writes[Hosts];
  int late_issue[Hosts];
  int parked_drops;
  int pending_drops;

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
    if (failed <= MaxReports) $display("sched: FAIL [%s] cycle %0d: %s", scen_name, cycle, msg);
  endfunction

  function automatic void check(bit cond, string msg);
    if (cond) passed++;
    else fail(msg);
  endfunction

  function automatic bit write_class(hf_opcode_e op);
    return op != HF_OP_RD;
  endfunction

  // Contexts of a kind that hosts below the kept count can still claim
  function automatic int unclaimed(int held[Hosts], int keep, int skip);
    int sum;
    sum = 0;
    for (int host = 0; host < Hosts; host++) begin
      if (host != skip && held[host] < keep) sum += keep - held[host];
    end
    return sum;
  endfunction

  // Whether the share lets a host take one more context of a kind
  // Within its cap and the host part, and while it owes fewer than the most,
  // a host takes one while it holds fewer than its kept contexts, or while it
  // is open and more are free than the other hosts can still claim as kept.
  // A read is owed while it holds its context, a write until its completion
  // has left, which outlasts its context.
  function automatic bit may_take(int held[Hosts], int owed[Hosts], int host, int limit, int keep,
                                  int most, int cap, bit open);
    int total;
    int free;
    total = 0;
    foreach (held[idx]) total += held[idx];
    free = limit - total;
    if (held[host] >= cap || free <= 0 || owed[host] >= most) return 1'b0;
    if (held[host] < keep) return 1'b1;
    return open && unclaimed(held, keep, host) < free;
  endfunction

  function automatic bit may_read(int host, int cap, bit open);
    return may_take(rd_busy, rd_busy, host, RdLimit, RdKeep, RdShareMax, cap, open);
  endfunction

  function automatic bit may_write(int host, int cap, bit open);
    return may_take(wr_busy, wr_owed, host, WrLimit, WrKeep, WrShareMax, cap, open);
  endfunction

  // Open flag that governs a host's context records of this cycle
  function automatic bit open_governs(int host);
    return open_seen[0][host];
  endfunction

  // Check the reference model against a reedsolo-made codeword
  function automatic void rs_selftest();
    logic [HF_DATA_W-1:0] data;
    for (int i = 0; i < 64; i++) data[8*i+:8] = 8'(i);
    check(rs_check(data) == 128'h58_8c_61_04_dc_ef_0b_a3_c9_ae_91_2f_99_08_60_02,
          "reference RS model disagrees with reedsolo vector 1");
    for (int i = 0; i < 64; i++) data[8*i+:8] = 8'((i * 37 + 11) & 255);
    check(rs_check(data) == 128'h06_29_63_15_c0_e8_ff_3c_d5_0f_5f_a5_a0_31_f0_33,
          "reference RS model disagrees with reedsolo vector 2");
  endfunction

  // Any matching context that conflicts with a command on this line
  function automatic bit conflict_on(logic [HF_SUB_LINE_W-1:0] line, bit wclass, int own_r,
                                     int own_w);
    for (int ctx = 0; ctx < RdCtx; ctx++) begin
      if (ctx != own_r && rctx_match[ctx] && descs[rctx_seq[ctx]].line == line &&
          (wclass || descs[rctx_seq[ctx]].op == HF_OP_WR_PTL)) begin
        return 1'b1;
      end
    end
    for (int ctx = 0; ctx < WrCtx; ctx++) begin
      if (ctx != own_w && wctx_match[ctx] && descs[wctx_seq[ctx]].line == line) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int count_readers(logic [HF_SUB_LINE_W-1:0] line);
    int count;
    count = 0;
    for (int ctx = 0; ctx < RdCtx; ctx++) begin
      if (rctx_match[ctx] && descs[rctx_seq[ctx]].line == line) count++;
    end
    return count;
  endfunction

  function automatic void clear_model();
    descs.delete();
    for (int host = 0; host < Hosts; host++) begin
      pending_q[host].delete();
      live_q[host].delete();
      rd_busy[host] = 0;
      wr_busy[host] = 0;
      rd_busy_max[host] = 0;
      wr_busy_max[host] = 0;
      wr_owed[host] = 0;
      wr_owed_max[host] = 0;
      cpl_wait[host].delete();
      rd_at_limit[host] = 1'b0;
      wr_at_limit[host] = 1'b0;
    end
    free_entries.delete();
    for (int entry = 0; entry < Entries; entry++) begin
      entry_seq[entry] = -1;
      free_entries.push_back(entry);
    end
    for (int ctx = 0; ctx < RdCtx; ctx++) begin
      rctx_seq[ctx]   = -1;
      rctx_busy[ctx]  = 1'b0;
      rctx_match[ctx] = 1'b0;
    end
    for (int ctx = 0; ctx < WrCtx; ctx++) begin
      wctx_seq[ctx]   = -1;
      wctx_busy[ctx]  = 1'b0;
      wctx_match[ctx] = 1'b0;
    end
    rd_total = 0;
    wr_total = 0;
    rd_cap_seen.delete();
    wr_cap_seen.delete();
    open_seen.delete();
    repeat (OpenLag) open_seen.push_back('0);
    rd_total_max = 0;
    wr_total_max = 0;
    line_lock.delete();
    land_q.delete();
    bresp_q.delete();
    merge_q.delete();
    unmatch_r_q.delete();
    free_r_q.delete();
    unmatch_w_q.delete();
    fetch_q.delete();
    wbk_q.delete();
    wbk_active = 1'b0;
    aw_order.delete();
    w_order.delete();
  endfunction

  function automatic void drive_idle();
    q_push             = '0;
    q_desc             = '0;
    wb_rd_gnt          = 1'b0;
    wb_rd_valid        = 1'b0;
    wb_rd_data         = '0;
    wbk_valid          = 1'b0;
    wbk                = '0;
    rctx_unmatch_valid = 1'b0;
    rctx_unmatch_id    = '0;
    rctx_free_valid    = 1'b0;
    rctx_free_id       = '0;
    wctx_unmatch_valid = 1'b0;
    wctx_unmatch_id    = '0;
    wctx_free_valid    = 1'b0;
    wctx_free_id       = '0;
    cpl_sent_valid     = 1'b0;
    cpl_sent_host      = '0;
    ar_ready           = 1'b0;
    aw_ready           = 1'b0;
    w_ready            = 1'b0;
  endfunction

  // Create one descriptor for a host
  function automatic void create(int host, hf_opcode_e op, logic [HF_SUB_LINE_W-1:0] line);
    desc_t desc;
    int seq;
    if (free_entries.size() == 0) return;
    seq = next_seq++;
    desc.issued = 1'b0;
    desc.fetched = 1'b0;
    desc.axi_done = 1'b0;
    desc.wbk_sent = 1'b0;
    desc.wbk_aw = 1'b0;
    desc.completed = 1'b0;
    desc.b_parked = 1'b0;
    desc.push_cycle = -1;
    desc.axi_cycle = 0;
    desc.host = host;
    desc.op = op;
    desc.line = line;
    desc.entry = free_entries.pop_front();
    desc.poison = chance(5);
    desc.tag = next_tag[host]++;
    desc.gen = HF_GEN_W'($urandom);
    for (int word = 0; word < HF_DATA_W / 32; word++) desc.data[32*word+:32] = $urandom;
    desc.mask = {$urandom, $urandom};
    desc.wdata = desc.data;
    desc.layout = expected_layout(rank[line[HF_SUB_LINE_W-1-:HF_RANK_W]], line, Cfg.SpareInFlight);
    desc.rctx = -1;
    desc.wctx = -1;
    entry_seq[desc.entry] = seq;
    descs[seq] = desc;
    pending_q[host].push_back(seq);
  endfunction

  function automatic hf_opcode_e random_op();
    int pick;
    pick = int'($urandom % 100);
    if (pick < pct_rd) return HF_OP_RD;
    if (pick < pct_rd + pct_wr) return HF_OP_WR;
    return HF_OP_WR_PTL;
  endfunction

  // Feed the host queues of the current scenario
  function automatic void generate_traffic();
    for (int host = 0; host < Hosts; host++) begin
      if (!gen_on[host] || gen_budget[host] == 0 || pending_q[host].size() >= 2) continue;
      case (scen)
        ScenDr2: create(host, HF_OP_RD, watch_line);
        ScenWeights: create(host, HF_OP_RD, line_set[host*4+rnd(0, 3)]);
        default: create(host, random_op(), line_set[rnd(0, line_set.size()-1)]);
      endcase
      if (gen_budget[host] > 0) gen_budget[host]--;
    end
  endfunction

  // Check a context record against the descriptor it names
  function automatic void take_records();
    int seq;
    if (rd_issue_valid) begin
      seq = entry_seq[rd_issue_meta.entry];
      if (seq < 0 || !descs.exists(seq)) begin
        fail($sformatf("read record for unknown entry %0d", rd_issue_meta.entry));
      end else begin
        desc_t desc;
        bit open;
        desc = descs[seq];
        check(!desc.issued && desc.op != HF_OP_WR, $sformatf("read record for seq %0d", seq));
        check(
            rd_issue_meta.host == HF_HOST_W'(desc.host) && rd_issue_meta.tag == desc.tag &&
              rd_issue_meta.gen == desc.gen && rd_issue_meta.poison == desc.poison &&
              rd_issue_meta.line == desc.line,
            $sformatf("read record fields of seq %0d", seq));
        check(rd_issue_meta.layout == desc.layout, $sformatf(
              "layout %p for line %h, expected %p", rd_issue_meta.layout, desc.line, desc.layout));
        check(rd_issue_meta.kind == (desc.op == HF_OP_WR_PTL ? HF_KIND_RMW : HF_KIND_HOST),
              "read record kind");
        check(!rctx_busy[rd_issue_ctx], $sformatf("read context %0d allocated twice", rd_issue_ctx
              ));
        open = open_governs(desc.host);
        check(may_read(desc.host, rd_cap_recent, open), $sformatf(
              "host %0d (open %0d) took a read context holding %0d, %0d free, %0d kept for others",
              desc.host,
              open,
              rd_busy[desc.host],
              RdLimit - rd_total,
              unclaimed(
                  rd_busy, RdKeep, desc.host
              )
              ));
        check_retired_issue(desc);
        if (desc.op == HF_OP_WR_PTL) begin
          check(
              wr_issue_valid && rd_issue_meta.wctx == wr_issue_ctx &&
                wr_issue_meta.kind == HF_KIND_RMW && int'(wr_issue_meta.entry) == desc.entry &&
                wr_issue_meta.tag == desc.tag,
              "partial write records");
        end
        check(!conflict_on(desc.line, write_class(desc.op), -1, -1), $sformatf(
              "seq %0d issued on line %h while a conflicting context matches", seq, desc.line));
        rctx_busy[rd_issue_ctx]  = 1'b1;
        rctx_match[rd_issue_ctx] = 1'b1;
        rctx_seq[rd_issue_ctx]   = seq;
        rd_busy[desc.host]++;
        rd_total++;
        desc.rctx   = int'(rd_issue_ctx);
        desc.issued = 1'b1;
        if (measure_on != 0) issue_count[desc.host]++;
        descs[seq] = desc;
      end
    end

    if (wr_issue_valid) begin
      seq = entry_seq[wr_issue_meta.entry];
      if (seq < 0 || !descs.exists(seq)) begin
        fail($sformatf("write record for unknown entry %0d", wr_issue_meta.entry));
      end else begin
        desc_t desc;
        bit open;
        desc = descs[seq];
        check(desc.op != HF_OP_RD && (desc.op == HF_OP_WR_PTL ? rd_issue_valid : !desc.issued),
              $sformatf("write record for seq %0d", seq));
        check(
            wr_issue_meta.host == HF_HOST_W'(desc.host) && wr_issue_meta.tag == desc.tag &&
              wr_issue_meta.gen == desc.gen && wr_issue_meta.kind ==
              (desc.op == HF_OP_WR_PTL ? HF_KIND_RMW : HF_KIND_HOST) && wr_issue_line == desc.line,
            $sformatf("write record fields of seq %0d", seq));
        check(!wctx_busy[wr_issue_ctx], $sformatf("write context %0d allocated twice", wr_issue_ctx
              ));
        open = open_governs(desc.host);
        check(may_write(desc.host, wr_cap_recent, open), $sformatf(
              "host %0d (open %0d) took a write context holding %0d and owed %0d, %0d free, %0d kept for others",
              desc.host,
              open,
              wr_busy[desc.host],
              wr_owed[desc.host],
              WrLimit - wr_total,
              unclaimed(
                  wr_busy, WrKeep, desc.host
              )
              ));
        if (desc.op == HF_OP_WR) begin
          check_retired_issue(desc);
          check(
              !conflict_on(desc.line, 1'b1, -1, -1), $sformatf(
              "write seq %0d issued on line %h while a conflicting context matches", seq, desc.line
              ));
          desc.issued = 1'b1;
          if (measure_on != 0) issue_count[desc.host]++;
        end
        wctx_busy[wr_issue_ctx]  = 1'b1;
        wctx_match[wr_issue_ctx] = 1'b1;
        wctx_seq[wr_issue_ctx]   = seq;
        wr_busy[desc.host]++;
        wr_owed[desc.host]++;
        wr_total++;
        desc.wctx  = int'(wr_issue_ctx);
        descs[seq] = desc;
      end
    end

    // Caps, shares and the reserve
    for (int host = 0; host < Hosts; host++) begin
      if (rd_busy[host] > rd_busy_max[host]) rd_busy_max[host] = rd_busy[host];
      if (wr_busy[host] > wr_busy_max[host]) wr_busy_max[host] = wr_busy[host];
      if (wr_owed[host] > wr_owed_max[host]) wr_owed_max[host] = wr_owed[host];
      if (rd_busy[host] > int'(rt_cfg.rd_ctx_cap) || wr_busy[host] > int'(rt_cfg.wr_ctx_cap)) begin
        fail($sformatf(
             "host %0d holds %0d read and %0d write contexts", host, rd_busy[host], wr_busy[host]));
      end
      if (rd_busy[host] > RdShareMax || wr_owed[host] > WrShareMax) begin
        fail($sformatf(
             "host %0d holds %0d read contexts and is owed %0d writes, more than its share",
             host,
             rd_busy[host],
             wr_owed[host]
             ));
      end
      if (!may_read(host, int'(rt_cfg.rd_ctx_cap), host_open[host])) rd_at_limit[host] = 1'b1;
      if (!may_write(host, int'(rt_cfg.wr_ctx_cap), host_open[host])) wr_at_limit[host] = 1'b1;
    end
    if (RdLimit - rd_total < unclaimed(rd_busy, RdKeep, -1)) begin
      fail($sformatf(
           "%0d read contexts free while hosts can still claim %0d as kept",
           RdLimit - rd_total,
           unclaimed(
               rd_busy, RdKeep, -1
           )
           ));
    end
    if (WrLimit - wr_total < unclaimed(wr_busy, WrKeep, -1)) begin
      fail($sformatf(
           "%0d write contexts free while hosts can still claim %0d as kept",
           WrLimit - wr_total,
           unclaimed(
               wr_busy, WrKeep, -1
           )
           ));
    end
    if (rd_total > rd_total_max) rd_total_max = rd_total;
    if (wr_total > wr_total_max) wr_total_max = wr_total;
    if (rd_total > RdLimit || wr_total > WrLimit) begin
      fail($sformatf("hosts hold %0d read and %0d write contexts", rd_total, wr_total));
    end
  endfunction

  // A retiring host issues only what was already being checked, and in drain
  // mode its writes
  function automatic void check_retired_issue(desc_t desc);
    if (retire_since[desc.host] >= 0 && cycle - retire_since[desc.host] > 3 &&
        (!drain_plan[desc.host] || desc.op == HF_OP_RD)) begin
      late_issue[desc.host]++;
      fail($sformatf("retiring host %0d issued op %0d", desc.host, desc.op));
    end
  endfunction

  // Check a removed head and give its entry back
  function automatic void take_discard();
    int host;
    int seq;
    int pos;
    if (!disc_valid) return;
    host = int'(disc.host);
    seq  = entry_seq[disc.entry];
    if (host >= Hosts || seq < 0 || !descs.exists(seq)) begin
      fail($sformatf("removed head for unknown entry %0d", disc.entry));
      return;
    end
    check(
        descs[seq].host == host && disc.tag == descs[seq].tag && disc.gen == descs[seq].gen &&
          disc.opcode == descs[seq].op && disc.line == descs[seq].line,
        $sformatf("removed head fields of seq %0d", seq));
    check(host_retire[host], $sformatf("head removed for running host %0d", host));
    check(!drain_plan[host] || descs[seq].op == HF_OP_RD, $sformatf(
          "host %0d lost a write in drain mode", host));
    pos = -1;
    foreach (live_q[host][idx]) begin
      if (pos < 0 && !descs[live_q[host][idx]].issued) pos = idx;
    end
    if (pos < 0 || live_q[host][pos] != seq) begin
      fail($sformatf("host %0d removed seq %0d ahead of an older head", host, seq));
      return;
    end
    passed++;
    if (u_dut.u_check.parked_q[host]) parked_drops++;
    if (u_dut.u_check.host_pend_q[host]) pending_drops++;
    live_q[host].delete(pos);
    descs[seq].issued    = 1'b1;
    descs[seq].completed = 1'b1;
    entry_seq[disc.entry] = -1;
    free_entries.push_back(int'(disc.entry));
    discarded[host]++;
    if (descs[seq].op != HF_OP_RD) discarded_writes[host]++;
  endfunction

  // Serve write buffer reads, data two cycles after the grant
  function automatic void serve_fetch();
    wb_rd_gnt = wb_rd_req && chance(pct_gnt);
    if (wb_rd_req && wb_rd_gnt) begin
      int seq;
      seq = entry_seq[wb_rd_entry];
      if (seq < 0 || descs[seq].op != HF_OP_WR || !descs[seq].issued || descs[seq].fetched) begin
        fail($sformatf("write buffer read of entry %0d", wb_rd_entry));
      end else begin
        descs[seq].fetched = 1'b1;
        fetch_q.push_back('{due: cycle + 2, seq: seq, data: descs[seq].data});
        entry_seq[wb_rd_entry] = -1;
        free_entries.push_back(int'(wb_rd_entry));
      end
    end
    wb_rd_valid = 1'b0;
    wb_rd_data  = '0;
    if (fetch_q.size() != 0 && fetch_q[0].due == cycle) begin
      fetch_t item;
      item        = fetch_q.pop_front();
      wb_rd_valid = 1'b1;
      wb_rd_data  = item.data;
    end
  endfunction

  // Checks common to every command reaching AXI
  function automatic void axi_command(int seq, int own_r, int own_w);
    desc_t desc;
    int pos;
    desc = descs[seq];
    check(!conflict_on(desc.line, write_class(desc.op), own_r, own_w), $sformatf(
          "AXI command of seq %0d while a conflicting context matches", seq));
    check(!line_lock.exists(desc.line), $sformatf(
          "AXI command of seq %0d inside a partial write", seq));
    pos = -1;
    foreach (live_q[desc.host][idx]) begin
      if (live_q[desc.host][idx] == seq) begin
        pos = idx;
        break;
      end
    end
    if (pos < 0) begin
      fail($sformatf("AXI command of seq %0d that was never queued", seq));
      return;
    end
    for (int idx = 0; idx < pos; idx++) begin
      desc_t older;
      older = descs[live_q[desc.host][idx]];
      if (older.line == desc.line && (write_class(older.op) || write_class(desc.op))) begin
        fail($sformatf(
             "host %0d seq %0d passed older seq %0d on line %h",
             desc.host,
             seq,
             live_q[desc.host][idx],
             desc.line
             ));
      end
    end
    passed++;
    live_q[desc.host].delete(pos);
    desc.axi_done  = 1'b1;
    desc.axi_cycle = cycle;
    descs[seq]     = desc;
    if (measure_on != 0) axi_cmds++;
  endfunction

  // Accept AXI beats and pair write data with commands
  function automatic void serve_axi();
    ar_ready = chance(pct_ar_ready);
    aw_ready = chance(pct_aw_ready);
    w_ready  = chance(pct_w_ready);

    if (ar_valid && ar_ready) begin
      int ctx;
      int seq;
      ctx = int'(ar.id[HF_RCTX_W-1:0]);
      seq = rctx_seq[ctx];
      check(ar.id[HF_AXI_ID_W-1:HF_RCTX_W] == '0 && rctx_busy[ctx] && seq >= 0, "ARID");
      if (seq >= 0) begin
        check(
            ar.addr == {descs[seq].line, 6'b0} && ar.len == 0 && ar.size == HF_AXI_SIZE_64B &&
              ar.burst == HF_AXI_BURST_INCR,
            $sformatf("AR fields of seq %0d", seq));
        axi_command(seq, ctx, descs[seq].wctx);
        if (descs[seq].op == HF_OP_WR_PTL) line_lock[descs[seq].line] = seq;
        land_q.push_back('{due: cycle + rnd(land_min, land_max), id: ctx});
      end
    end

    if (aw_valid && aw_ready) begin
      int ctx;
      int seq;
      ctx = int'(aw.id[HF_WCTX_W-1:0]);
      seq = wctx_seq[ctx];
      check(aw.id[HF_AXI_ID_W-1:HF_WCTX_W] == '0 && wctx_busy[ctx] && seq >= 0, "AWID");
      if (seq >= 0) begin
        check(
            aw.addr == {descs[seq].line, 6'b0} && aw.len == 0 && aw.size == HF_AXI_SIZE_64B &&
              aw.burst == HF_AXI_BURST_INCR,
            $sformatf("AW fields of seq %0d", seq));
        if (descs[seq].op == HF_OP_WR) begin
          check(descs[seq].fetched, $sformatf("AW of seq %0d host1_before its data was read", seq));
          axi_command(seq, -1, ctx);
        end else begin
          check(descs[seq].wbk_sent && !descs[seq].wbk_aw && line_lock.exists(descs[seq].line
                ) && line_lock[descs[seq].line] == seq, $sformatf("write-back AW of seq %0d", seq));
          check(!conflict_on(descs[seq].line, 1'b1, descs[seq].rctx, ctx), $sformatf(
                "write-back of seq %0d while a conflicting context matches", seq));
          descs[seq].wbk_aw = 1'b1;
          if (measure_on != 0) axi_cmds++;
        end
        aw_order.push_back(ctx);
      end
    end

    if (w_valid && w_ready) begin
      w_order.push_back('{data: w.data, user: w.user, strb: w.strb, last: w.last});
    end

    // Write data follows the command order
    while (aw_order.size() != 0 && w_order.size() != 0) begin
      int ctx;
      int seq;
      wbeat_t beat;
      ctx  = aw_order.pop_front();
      beat = w_order.pop_front();
      seq  = wctx_seq[ctx];
      check(beat.strb == '1 && beat.last, "WSTRB or WLAST");
      check(beat.data == descs[seq].wdata, $sformatf("WDATA of seq %0d", seq));
      check(beat.user == expected_user(descs[seq].wdata, descs[seq].poison, descs[seq].layout),
            $sformatf(
            "WUSER of seq %0d (layout %p poison %0d)", seq, descs[seq].layout, descs[seq].poison));
      if (b_hold[descs[seq].host]) begin
        descs[seq].b_parked = 1'b1;
        bresp_q.push_back('{due: HoldDue, id: ctx});
      end else begin
        bresp_q.push_back('{due: cycle + rnd(bresp_min, bresp_max), id: ctx});
      end
    end
  endfunction

  // Let the held B responses of a host arrive
  function automatic void release_b(int host);
    b_hold[host] = 1'b0;
    foreach (bresp_q[idx]) begin
      int seq;
      seq = wctx_seq[bresp_q[idx].id];
      if (bresp_q[idx].due == HoldDue && descs[seq].host == host) begin
        bresp_q[idx].due    = cycle + rnd(bresp_min, bresp_max);
        descs[seq].b_parked = 1'b0;
      end
    end
  endfunction

  // Pop the first due event of a list
  function automatic bit take_due(ref event_t list[$], output int id);
    foreach (list[idx]) begin
      if (list[idx].due <= cycle) begin
        id = list[idx].id;
        list.delete(idx);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Memory model completions
  function automatic void memory_events();
    int id;
    while (take_due(
        land_q, id
    )) begin
      unmatch_r_q.push_back('{due: cycle + rnd(0, unmatch_max), id: id});
    end
    while (take_due(
        bresp_q, id
    )) begin
      int seq;
      seq = wctx_seq[id];
      memory[descs[seq].line] = descs[seq].wdata;
      if (descs[seq].op == HF_OP_WR_PTL) line_lock.delete(descs[seq].line);
      unmatch_w_q.push_back('{due: cycle + rnd(0, unmatch_max), id: id});
    end
    while (take_due(
        merge_q, id
    )) begin
      int seq;
      logic [HF_DATA_W-1:0] old_line;
      logic [HF_DATA_W-1:0] merged;
      seq = rctx_seq[id];
      old_line = memory.exists(descs[seq].line) ? memory[descs[seq].line] : '0;
      for (int idx = 0; idx < HF_MASK_W; idx++) begin
        merged[8*idx+:8] = descs[seq].mask[idx] ? descs[seq].data[8*idx+:8] : old_line[8*idx+:8];
      end
      descs[seq].wdata = merged;
      wbk_q.push_back('{due: cycle + rnd(0, 3), seq: seq,
                      wbk: '{
                          wctx: HF_WCTX_W'(descs[seq].wctx),
                          poison: descs[seq].poison,
                          key_id: '0,
                          data: merged
                      }
                      });
      free_r_q.push_back('{due: cycle, id: id});
    end
  endfunction

  // Drive at most one pulse on each retirement port
  function automatic void retire();
    int id;
    int sendable[$];
    rctx_unmatch_valid = 1'b0;
    rctx_free_valid    = 1'b0;
    wctx_unmatch_valid = 1'b0;
    wctx_free_valid    = 1'b0;
    cpl_sent_valid     = 1'b0;

    if (take_due(unmatch_r_q, id)) begin
      int seq;
      seq                = rctx_seq[id];
      rctx_unmatch_valid = 1'b1;
      rctx_unmatch_id    = HF_RCTX_W'(id);
      rctx_match[id]     = 1'b0;
      if (descs[seq].op == HF_OP_WR_PTL) begin
        merge_q.push_back('{due: cycle + rnd(1, merge_max), id: id});
      end else begin
        descs[seq].completed = 1'b1;
        if (!withhold[descs[seq].host]) begin
          free_r_q.push_back('{due: cycle + rnd(free_min, free_max), id: id});
        end
      end
    end

    if (take_due(free_r_q, id)) begin
      rctx_free_valid = 1'b1;
      rctx_free_id    = HF_RCTX_W'(id);
      rctx_busy[id]   = 1'b0;
      rd_busy[descs[rctx_seq[id]].host]--;
      rd_total--;
    end

    // Free a write context at its B, as the return buffer does, and queue its completion no
    // earlier than the buffer's grant and slot read stages can send it
    if (take_due(unmatch_w_q, id)) begin
      int seq;
      int host;
      seq                  = wctx_seq[id];
      host                 = descs[seq].host;
      wctx_unmatch_valid   = 1'b1;
      wctx_unmatch_id      = HF_WCTX_W'(id);
      wctx_match[id]       = 1'b0;
      wctx_free_valid      = 1'b1;
      wctx_free_id         = HF_WCTX_W'(id);
      wctx_busy[id]        = 1'b0;
      descs[seq].completed = 1'b1;
      wr_busy[host]--;
      wr_total--;
      cpl_wait[host].push_back(cycle + 2 + rnd(cpl_min, cpl_max));
    end

    // Send one due completion of a host that takes responses
    for (int host = 0; host < Hosts; host++) begin
      if (!withhold[host] && cpl_wait[host].size() != 0 && cpl_wait[host][0] <= cycle) begin
        sendable.push_back(host);
      end
    end
    if (sendable.size() != 0) begin
      int host;
      host = sendable[rnd(0, sendable.size()-1)];
      void'(cpl_wait[host].pop_front());
      cpl_sent_valid = 1'b1;
      cpl_sent_host  = HF_HOST_W'(host);
      wr_owed[host]--;
    end
  endfunction

  // Offer merged lines, holding each until taken
  function automatic void drive_wbk();
    if (!wbk_active && wbk_q.size() != 0 && wbk_q[0].due <= cycle) begin
      wbk_cur    = wbk_q.pop_front();
      wbk_active = 1'b1;
    end
    wbk_valid = wbk_active;
    wbk       = wbk_active ? wbk_cur.wbk : '0;
    if (wbk_active && wbk_ready) begin
      descs[wbk_cur.seq].wbk_sent = 1'b1;
      wbk_active = 1'b0;
    end
  endfunction

  // Push queued descriptors when the queue has room
  function automatic void drive_pushes();
    for (int host = 0; host < Hosts; host++) begin
      q_push[host] = 1'b0;
      q_desc[host] = '0;
      if (pending_q[host].size() != 0 && q_ready[host]) begin
        int seq;
        desc_t desc;
        seq                   = pending_q[host].pop_front();
        desc                  = descs[seq];
        q_push[host]          = 1'b1;
        q_desc[host].opcode   = desc.op;
        q_desc[host].host     = HF_HOST_W'(desc.host);
        q_desc[host].tag      = desc.tag;
        q_desc[host].gen      = desc.gen;
        q_desc[host].entry    = HF_ENTRY_W'(desc.entry);
        q_desc[host].line     = desc.line;
        q_desc[host].poison   = desc.poison;
        descs[seq].push_cycle = cycle;
        live_q[host].push_back(seq);
      end
    end
  endfunction

  // One cycle of the environment, run at the falling edge
  bit env_on;
  int reset_left;

  // Release reset at a falling edge and serve the first cycle after it
  always @(negedge clk) begin
    if (!rst_n) begin
      check(
          q_ready == '0 && !wbk_ready && !bg_ready && !ar_valid && !aw_valid && !w_valid && !wb_rd_req &&
            !rd_issue_valid && !wr_issue_valid,
          "a port is open during reset");
    end
    if (reset_left > 0) begin
      reset_left--;
      if (reset_left == 0) begin
        rst_n  = 1'b1;
        env_on = 1'b1;
      end
    end
    if (env_on) step();
  end

  // Sample removed heads once this cycle's inputs have settled
  always @(negedge clk) begin
    #1;
    if (env_on) take_discard();
  end

  // Keep the largest cap of the last four cycles
  function automatic void track_caps();
    rd_cap_seen.push_back(int'(rt_cfg.rd_ctx_cap));
    wr_cap_seen.push_back(int'(rt_cfg.wr_ctx_cap));
    while (rd_cap_seen.size() > 4) void'(rd_cap_seen.pop_front());
    while (wr_cap_seen.size() > 4) void'(wr_cap_seen.pop_front());
    rd_cap_recent = 0;
    wr_cap_recent = 0;
    foreach (rd_cap_seen[idx]) begin
      if (rd_cap_seen[idx] > rd_cap_recent) rd_cap_recent = rd_cap_seen[idx];
    end
    foreach (wr_cap_seen[idx]) begin
      if (wr_cap_seen[idx] > wr_cap_recent) wr_cap_recent = wr_cap_seen[idx];
    end
  endfunction

  // Close and open hosts at random, leaving a retiring port open as its block does
  function automatic void churn_open();
    for (int host = 0; host < Hosts; host++) begin
      if (retire_plan[host]) open_plan[host] = 1'b1;
      else if (chance(2)) open_plan[host] = !open_plan[host];
    end
  endfunction

  // Drive the open flags and keep the window that the records are checked against
  function automatic void track_open();
    for (int host = 0; host < Hosts; host++) host_open[host] = open_plan[host];
    open_seen.push_back(host_open);
    while (open_seen.size() > OpenLag + 1) void'(open_seen.pop_front());
  endfunction

  // Count cycles in which a closed host at its kept contexts has a command of that kind queued
  function automatic void count_closed_full();
    for (int host = 0; host < Hosts; host++) begin
      bit rd_wait;
      bit wr_wait;
      if (open_governs(host)) continue;
      rd_wait = 1'b0;
      wr_wait = 1'b0;
      foreach (live_q[host][idx]) begin
        if (!descs[live_q[host][idx]].issued) begin
          if (descs[live_q[host][idx]].op != HF_OP_WR) rd_wait = 1'b1;
          if (descs[live_q[host][idx]].op != HF_OP_RD) wr_wait = 1'b1;
        end
      end
      if ((rd_wait && rd_busy[host] >= RdKeep) || (wr_wait && wr_busy[host] >= WrKeep)) begin
        closed_full_cycles++;
        return;
      end
    end
  endfunction

  function automatic void step();
    cycle++;
    track_caps();
    if (open_churn) churn_open();
    track_open();
    count_closed_full();

    // Injection never fires, because any armed device is past the last one, and no background
    // request exists
    if (inj_fired) fail("inj_fired_o asserted with no device armed");
    if (bg_drop_valid) fail($sformatf("background drop of line %h with no request", bg_drop_line));
    for (int host = 0; host < Hosts; host++) begin
      if (retire_plan[host] && !host_retire[host]) retire_since[host] = cycle;
      if (!retire_plan[host]) retire_since[host] = -1;
      host_retire[host] = retire_plan[host];
      host_drain[host]  = retire_plan[host] && drain_plan[host];
      disc_ready[host]  = chance(pct_disc_ready);
    end
    if (cycle > WatchdogCycles) begin
      $display("sched: FAIL watchdog expired in %s", scen_name);
      $display("sched: %0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog");
    end
    take_records();
    release_entries_recent();
    serve_fetch();
    serve_axi();
    memory_events();
    retire();
    drive_wbk();
    generate_traffic();
    drive_pushes();
    if (scen == ScenDr3) begin
      int readers;
      readers = count_readers(watch_line);
      if (readers > line_readers_max) line_readers_max = readers;
    end
  endfunction

  // Free the entries of reads and partial writes as their records arrive
  function automatic void release_entries_recent();
    if (rd_issue_valid) begin
      int entry;
      entry = int'(rd_issue_meta.entry);
      if (entry_seq[entry] >= 0) begin
        descs[entry_seq[entry]].entry = -1;
        entry_seq[entry] = -1;
        free_entries.push_back(entry);
      end
    end
  endfunction

  // Reset the DUT and the environment together
  // Scenario code runs at the rising edge, between environment steps
  task automatic apply_reset(int cycles);
    @(posedge clk);
    env_on = 1'b0;
    rst_n = 1'b0;
    host_retire = '0;
    host_drain = '0;
    host_open = '1;
    drive_idle();
    clear_model();
    reset_left = cycles;
    wait (env_on);
  endtask

  function automatic void set_defaults();
    for (int host = 0; host < Hosts; host++) begin
      retire_plan[host]      = 1'b0;
      drain_plan[host]       = 1'b0;
      retire_since[host]     = -1;
      discarded[host]        = 0;
      discarded_writes[host] = 0;
      late_issue[host]       = 0;
      gen_on[host]           = 1'b0;
      withhold[host]         = 1'b0;
      b_hold[host]           = 1'b0;
      open_plan[host]        = 1'b1;
      gen_budget[host]       = -1;
      issue_count[host]      = 0;
    end
    rt_cfg             = hf_default_rt_cfg(Cfg);
    pct_ar_ready       = 70;
    pct_aw_ready       = 70;
    pct_w_ready        = 70;
    pct_gnt            = 80;
    land_min           = 5;
    land_max           = 60;
    unmatch_max        = 4;
    free_min           = 0;
    free_max           = 30;
    merge_max          = 10;
    bresp_min          = 1;
    bresp_max          = 20;
    cpl_min            = 0;
    cpl_max            = 30;
    pct_rd             = 50;
    pct_wr             = 30;
    axi_cmds           = 0;
    measure_on         = 0;
    line_readers_max   = 0;
    closed_full_cycles = 0;
    open_churn         = 1'b0;
    scen_failed        = 0;
    pct_disc_ready     = 100;
    line_set.delete();
  endfunction

  // Ranks: normal, degraded, spared, and one half spared below its watermark
  function automatic void set_ranks();
    rank = '0;
    rank[1].failed = 1'b1;
    rank[1].dev = 4'd3;
    rank[2].failed = 1'b1;
    rank[2].dev = 4'd8;
    rank[2].spared = 1'b1;
    rank[3].failed = 1'b1;
    rank[3].dev = 4'd5;
    rank[3].watermark = HF_RANK_LINE_W'(32'h100);
    rank[3].window = HF_SPARE_WINDOW_W'('b0010_0100);
  endfunction

  function automatic logic [HF_SUB_LINE_W-1:0] make_line(int rank_idx, int offset);
    return {HF_RANK_W'(rank_idx), HF_RANK_LINE_W'(offset)};
  endfunction

  // Run until every queued descriptor has finished its memory access
  task automatic drain(int limit, bit allow_stuck);
    int start;
    bit busy;
    for (int host = 0; host < Hosts; host++) gen_on[host] = 1'b0;
    start = cycle;
    do begin
      @(posedge clk);
      busy = 1'b0;
      foreach (descs[seq]) begin
        if (withhold[descs[seq].host] && !descs[seq].issued) continue;
        if (descs[seq].b_parked) continue;
        if (!descs[seq].completed) busy = 1'b1;
      end
      for (int host = 0; host < Hosts; host++) begin
        if (!withhold[host] && pending_q[host].size() != 0) busy = 1'b1;
      end
    end while (busy && cycle - start < limit);
    if (busy) begin
      int shown;
      shown = 0;
      fail($sformatf("traffic did not drain within %0d cycles", limit));
      foreach (descs[seq]) begin
        if (!descs[seq].completed && shown < 5 && !descs[seq].b_parked &&
            !(withhold[descs[seq].host] && !descs[seq].issued)) begin
          $display("sched:   stuck seq %0d host %0d op %0d line %h issued %0d axi %0d", seq,
                   descs[seq].host, descs[seq].op, descs[seq].line, descs[seq].issued,
                   descs[seq].axi_done);
          shown++;
        end
      end
    end else begin
      passed++;
    end
    if (!allow_stuck) begin
      foreach (descs[seq]) begin
        if (!descs[seq].issued) fail($sformatf("seq %0d never issued", seq));
      end
    end
    repeat (50) @(posedge clk);
  endtask

  task automatic finish_scenario();
    $display("sched: %s done, %0d failures", scen_name, scen_failed);
  endtask

  // Random traffic over a few lines with a reset in the middle
  task automatic run_random();
    int reset_end;
    int first_push;
    scen = ScenRandom;
    scen_name = "random";
    set_defaults();
    set_ranks();
    for (int idx = 0; idx < 4; idx++) line_set.push_back(make_line(0, idx));
    for (int idx = 0; idx < 3; idx++) line_set.push_back(make_line(1, 16 + idx));
    for (int idx = 0; idx < 3; idx++) line_set.push_back(make_line(2, 32 + idx));
    line_set.push_back(make_line(3, 'h10));
    line_set.push_back(make_line(3, 'h180));
    // Published window lines, a clear one, and one past the window with a set bit's remainder
    line_set.push_back(make_line(3, 'h102));
    line_set.push_back(make_line(3, 'h103));
    line_set.push_back(make_line(3, 'h105));
    line_set.push_back(make_line(3, 'h10a));
    open_churn = 1'b1;
    apply_reset(5);
    for (int host = 0; host < Hosts; host++) gen_on[host] = 1'b1;
    $display("sched: random traffic, %0d hosts over %0d lines", Hosts, line_set.size());
    repeat (6000) @(posedge clk);
    $display("sched: reset in mid-traffic at cycle %0d, %0d descriptors in flight", cycle,
             count_open());
    apply_reset(4);
    reset_end = cycle;
    for (int host = 0; host < Hosts; host++) gen_on[host] = 1'b1;
    repeat (6000) @(posedge clk);
    first_push = cycle;
    foreach (descs[seq]) begin
      if (descs[seq].push_cycle >= 0 && descs[seq].push_cycle < first_push) begin
        first_push = descs[seq].push_cycle;
      end
    end
    $display("sched: first push %0d cycles after reset ended", first_push - reset_end);
    check(first_push - reset_end <= 2, "queues not ready right after reset");
    check_churn();
    drain(3000, 1'b0);
    finish_scenario();
  endtask

  // Check that random closing held hosts at their kept contexts, then open every host
  function automatic void check_churn();
    $display("sched: %s closed hosts waited at their kept contexts in %0d cycles", scen_name,
             closed_full_cycles);
    check(closed_full_cycles > 0, "no closed host ever waited at its kept contexts");
    open_churn = 1'b0;
    for (int host = 0; host < Hosts; host++) open_plan[host] = 1'b1;
  endfunction

  // More than 64 reads on one line, then writes
  task automatic run_dr3();
    bit all_out;
    scen = ScenDr3;
    scen_name = "dr3";
    set_defaults();
    set_ranks();
    pct_ar_ready = 100;
    pct_aw_ready = 100;
    pct_w_ready = 100;
    land_min = 200;
    land_max = 260;
    watch_line = make_line(0, 'h77);
    apply_reset(5);
    for (int host = 0; host < 4; host++) begin
      for (int idx = 0; idx < 18; idx++) create(host, HF_OP_RD, watch_line);
    end
    create(0, HF_OP_WR, watch_line);
    do begin
      @(posedge clk);
      all_out = 1'b1;
      foreach (descs[seq]) if (descs[seq].op == HF_OP_RD && !descs[seq].axi_done) all_out = 1'b0;
    end while (!all_out && cycle < WatchdogCycles);
    create(4, HF_OP_WR, watch_line);
    create(5, HF_OP_WR_PTL, watch_line);
    drain(2000, 1'b0);
    $display("sched: dr3 saw %0d reads matching on one line", line_readers_max);
    check(line_readers_max > 64, $sformatf("only %0d reads in flight on the line", line_readers_max
          ));
    finish_scenario();
  endtask

  // Read storm from two hosts with a write and a partial write of others
  task automatic run_dr2();
    int write_seq;
    int ptl_seq;
    int write_wait;
    int ptl_wait;
    scen = ScenDr2;
    scen_name = "dr2";
    set_defaults();
    set_ranks();
    pct_ar_ready = 90;
    pct_aw_ready = 90;
    pct_w_ready = 90;
    land_min = 20;
    land_max = 60;
    free_max = 5;
    watch_line = make_line(1, 'h5);
    apply_reset(5);
    gen_on[0] = 1'b1;
    gen_on[1] = 1'b1;
    repeat (300) @(posedge clk);
    write_seq = next_seq;
    create(2, HF_OP_WR, watch_line);
    repeat (400) @(posedge clk);
    ptl_seq = next_seq;
    create(3, HF_OP_WR_PTL, watch_line);
    repeat (1500) @(posedge clk);
    write_wait = descs[write_seq].axi_done ? descs[write_seq].axi_cycle - descs[write_seq].push_cycle : -1;
    ptl_wait = descs[ptl_seq].axi_done ? descs[ptl_seq].axi_cycle - descs[ptl_seq].push_cycle : -1;
    $display("sched: dr2 write waited %0d cycles, partial write %0d cycles, readers issued %0d",
             write_wait, ptl_wait, live_count_done(0) + live_count_done(1));
    check(write_wait >= 0 && write_wait <= 400, "write starved by the read storm");
    check(ptl_wait >= 0 && ptl_wait <= 400, "partial write starved by the read storm");
    drain(3000, 1'b0);
    finish_scenario();
  endtask

  function automatic int count_open();
    int count;
    count = 0;
    foreach (descs[seq]) if (!descs[seq].completed) count++;
    return count;
  endfunction

  function automatic int live_count_done(int host);
    int count;
    count = 0;
    foreach (descs[seq]) if (descs[seq].host == host && descs[seq].axi_done) count++;
    return count;
  endfunction

  // Contexts of one kind that host 0 can take while host 1 holds the given number
  function automatic int reach_beside(int limit, int keep, int most, int cap, int other);
    int held[Hosts];
    foreach (held[idx]) held[idx] = 0;
    held[1] = other;
    while (may_take(held, held, 0, limit, keep, most, cap, 1'b1)) held[0]++;
    return held[0];
  endfunction

  // Contexts that hosts arriving in the given order take from what the others hold and owe,
  // when none is ever freed
  function automatic void fill_from(ref int held[Hosts], ref int owed[Hosts], input bit open[Hosts],
                                    int limit, int keep, int most, int cap, int order[$],
                                    int demand, ref int expected[$]);
    expected.delete();
    foreach (order[idx]) begin
      while (held[order[idx]] < demand && may_take(
          held, owed, order[idx], limit, keep, most, cap, open[order[idx]]
      )) begin
        held[order[idx]]++;
        owed[order[idx]]++;
      end
      expected.push_back(held[order[idx]]);
    end
  endfunction

  // The same from an empty table with every host open
  function automatic void fill_in_turn(int limit, int keep, int most, int cap, int order[$],
                                       int demand, ref int expected[$]);
    int held[Hosts];
    int owed[Hosts];
    bit open[Hosts];
    foreach (held[idx]) begin
      held[idx] = 0;
      owed[idx] = 0;
      open[idx] = 1'b1;
    end
    fill_from(held, owed, open, limit, keep, most, cap, order, demand, expected);
  endfunction

  function automatic string list_text(int values[$]);
    string text;
    text = "";
    foreach (values[idx]) text = {text, (idx == 0) ? "" : " ", $sformatf("%0d", values[idx])};
    return text;
  endfunction

  // One pass of hosts on shared lines, hosts below the measured one optionally taking no
  // responses
  task automatic withhold_pass(string name, int measured, bit hold, output int issued,
                               output int max_wait);
    int measured_before;
    scen = ScenWithhold;
    scen_name = hold ? name : {name, "-baseline"};
    set_defaults();
    set_ranks();
    for (int idx = 0; idx < 6; idx++) line_set.push_back(make_line(idx % 4, 'h40 + idx));
    apply_reset(5);
    for (int host = 0; host < measured; host++) withhold[host] = hold;
    for (int host = 0; host <= measured; host++) gen_on[host] = 1'b1;
    repeat (1500) @(posedge clk);
    measured_before = live_count_done(measured);
    repeat (2500) @(posedge clk);
    issued = live_count_done(measured) - measured_before;
    for (int host = 0; host < measured; host++) begin
      $display("sched: %s host %0d peaks at %0d read and %0d write contexts", scen_name, host,
               rd_busy_max[host], wr_busy_max[host]);
    end
    $display("sched: %s host %0d issued %0d, %0d read and %0d write contexts free at the end",
             scen_name, measured, issued, RdLimit - rd_total, WrLimit - wr_total);

    // Check that every withheld host was stopped by its cap, its share or its owed writes
    if (hold) begin
      for (int host = 0; host < measured; host++) begin
        check(rd_at_limit[host] || wr_at_limit[host], $sformatf(
              "withheld host %0d never reached its cap, its share or its owed writes", host));
      end
    end

    // Check that one withheld host reaches a cap or the most writes it may be owed, which the
    // share allows beside one other host
    if (hold && measured == 1) begin
      int rd_reach;
      int wr_reach;
      rd_reach = reach_beside(RdLimit, RdKeep, RdShareMax, int'(rt_cfg.rd_ctx_cap),
                              int'(rt_cfg.rd_ctx_cap));
      wr_reach = reach_beside(WrLimit, WrKeep, WrShareMax, int'(rt_cfg.wr_ctx_cap),
                              int'(rt_cfg.wr_ctx_cap));
      check(
          rd_busy_max[0] == rd_reach || wr_busy_max[0] == wr_reach || wr_owed_max[0] == WrShareMax,
          $sformatf(
          "withheld host never reached a cap (%0d read or %0d write contexts) or %0d owed writes",
          rd_reach,
          wr_reach,
          WrShareMax
          ));
    end
    drain(3000, hold);
    max_wait = 0;
    foreach (descs[seq]) begin
      if (descs[seq].host == measured && descs[seq].axi_done &&
          descs[seq].axi_cycle - descs[seq].push_cycle > max_wait) begin
        max_wait = descs[seq].axi_cycle - descs[seq].push_cycle;
      end
    end
    $display("sched: %s host %0d waited at most %0d cycles from queue to AXI", scen_name, measured,
             max_wait);
    finish_scenario();
  endtask

  // The measured host must do as well as when the hosts below it behave
  task automatic run_withhold(string name, int measured);
    int base_issued;
    int base_wait;
    int held_issued;
    int held_wait;
    withhold_pass(name, measured, 1'b0, base_issued, base_wait);
    withhold_pass(name, measured, 1'b1, held_issued, held_wait);
    check(held_issued * 10 >= base_issued * 8, $sformatf(
          "host %0d issued %0d with %0d hosts withholding, %0d without",
          measured,
          held_issued,
          measured,
          base_issued
          ));
    check(held_wait <= base_wait + base_wait / 2 + 50, $sformatf(
          "host %0d waited up to %0d cycles with %0d hosts withholding, %0d without",
          measured,
          held_wait,
          measured,
          base_wait
          ));
  endtask

  // Hosts that take no responses arrive one after another, reads on hosts 0 to 3 and writes
  // on hosts 4 to 7 whose B responses are held back, and each stops at its cap or where the
  // share refuses it. The next host of each kind behaves and must still issue all it has.
  task automatic run_caps(string name, int rd_cap, int wr_cap, int holders, int demand);
    int rd_order [$];
    int wr_order [$];
    int rd_expect[$];
    int wr_expect[$];
    int rd_peak;
    int wr_peak;
    int rd_done;
    int wr_done;
    scen = ScenCaps;
    scen_name = name;
    set_defaults();
    set_ranks();
    rt_cfg.rd_ctx_cap = (HF_RCTX_W + 1)'(rd_cap);
    rt_cfg.wr_ctx_cap = (HF_WCTX_W + 1)'(wr_cap);
    pct_ar_ready = 100;
    pct_aw_ready = 100;
    pct_w_ready = 100;
    // Delay every free and B response, so that the behaving hosts reach their share before
    // any context of theirs frees
    free_min = 150;
    free_max = 200;
    bresp_min = 150;
    bresp_max = 200;
    apply_reset(5);

    // Compute each host's contexts from the share
    for (int stage = 0; stage <= holders; stage++) begin
      rd_order.push_back(stage);
      wr_order.push_back(stage + 4);
    end
    fill_in_turn(RdLimit, RdKeep, RdShareMax, rd_cap, rd_order, demand, rd_expect);
    fill_in_turn(WrLimit, WrKeep, WrShareMax, wr_cap, wr_order, demand, wr_expect);
    rd_peak = 0;
    wr_peak = 0;
    foreach (rd_expect[stage]) rd_peak += rd_expect[stage];
    foreach (wr_expect[stage]) wr_peak += wr_expect[stage];
    $display("sched: %s with caps %0d and %0d, expected read contexts %s, write contexts %s",
             scen_name, rd_cap, wr_cap, list_text(rd_expect), list_text(wr_expect));

    // Fill the withholding hosts one stage at a time, holding back the B responses of the
    // writing ones, because a write context is freed at its B
    for (int host = 0; host < holders; host++) begin
      withhold[host]   = 1'b1;
      withhold[host+4] = 1'b1;
      b_hold[host+4]   = 1'b1;
    end
    for (int stage = 0; stage <= holders; stage++) begin
      for (int idx = 0; idx < demand; idx++) begin
        create(stage, HF_OP_RD, make_line(stage, stage * 128 + idx));
        create(stage + 4, HF_OP_WR, make_line(stage, (stage + 4) * 128 + idx));
      end
      repeat (500) @(posedge clk);
      if (stage < holders) begin
        check(rd_busy[stage] == rd_expect[stage], $sformatf(
              "withheld host %0d holds %0d read contexts, expected %0d",
              stage,
              rd_busy[stage],
              rd_expect[stage]
              ));
        check(wr_busy[stage+4] == wr_expect[stage], $sformatf(
              "withheld host %0d holds %0d write contexts, expected %0d",
              stage + 4,
              wr_busy[stage+4],
              wr_expect[stage]
              ));
      end
    end

    // Let the behaving hosts finish, then check them and the pool peaks
    drain(6000, 1'b1);
    rd_done = 0;
    wr_done = 0;
    foreach (descs[seq]) begin
      if (descs[seq].host == holders && descs[seq].issued) rd_done++;
      if (descs[seq].host == holders + 4 && descs[seq].issued) wr_done++;
    end
    $display(
        "sched: %s peaks at %0d read and %0d write contexts, behaving hosts issued %0d and %0d",
        scen_name, rd_total_max, wr_total_max, rd_done, wr_done);
    check(rd_done == demand && wr_done == demand, $sformatf(
          "behaving hosts issued %0d reads and %0d writes of %0d", rd_done, wr_done, demand));
    check(rd_busy_max[holders] == rd_expect[holders], $sformatf(
          "behaving host %0d peaked at %0d read contexts, expected %0d",
          holders,
          rd_busy_max[holders],
          rd_expect[holders]
          ));
    check(wr_busy_max[holders+4] == wr_expect[holders], $sformatf(
          "behaving host %0d peaked at %0d write contexts, expected %0d",
          holders + 4,
          wr_busy_max[holders+4],
          wr_expect[holders]
          ));
    check(rd_total_max == rd_peak, $sformatf(
          "read contexts peaked at %0d, expected %0d", rd_total_max, rd_peak));
    check(wr_total_max == wr_peak, $sformatf(
          "write contexts peaked at %0d, expected %0d", wr_total_max, wr_peak));
    for (int host = 0; host < holders; host++) begin
      check(rd_busy[host] == rd_expect[host] && wr_busy[host+4] == wr_expect[host], $sformatf(
            "withheld hosts %0d and %0d changed their contexts", host, host + 4));
    end

    // Release the withheld contexts before the caps return to their reset values
    apply_reset(5);
    finish_scenario();
  endtask

  // Hosts 0 to 6 take no responses, have their B responses held back and arrive one after
  // another with 40 requests of one kind each, then host 7 sends 40 and takes its responses. However the first hosts fill
  // the table, host 7 must find its kept contexts and issue every request.
  task automatic run_keep(string name, hf_opcode_e op, int rd_cap, int wr_cap);
    localparam int Demand = 40;
    bit read;
    string kind;
    int order[$];
    int expected[$];
    int peak;
    int done;
    int held;
    scen = ScenKeep;
    scen_name = name;
    set_defaults();
    set_ranks();
    rt_cfg.rd_ctx_cap = (HF_RCTX_W + 1)'(rd_cap);
    rt_cfg.wr_ctx_cap = (HF_WCTX_W + 1)'(wr_cap);
    pct_ar_ready = 100;
    pct_aw_ready = 100;
    pct_w_ready = 100;
    free_min = 150;
    free_max = 200;
    bresp_min = 150;
    bresp_max = 200;
    apply_reset(5);
    read = op == HF_OP_RD;
    kind = read ? "read" : "write";

    // Compute each host's contexts from the share
    for (int host = 0; host < Hosts; host++) order.push_back(host);
    if (read) fill_in_turn(RdLimit, RdKeep, RdShareMax, rd_cap, order, Demand, expected);
    else fill_in_turn(WrLimit, WrKeep, WrShareMax, wr_cap, order, Demand, expected);
    peak = 0;
    foreach (expected[host]) peak += expected[host];
    $display("sched: %s with caps %0d and %0d, expected %s contexts %s", scen_name, rd_cap, wr_cap,
             kind, list_text(expected));

    // Fill the withholding hosts one at a time, then send the behaving host's requests. The
    // B responses of the withholding hosts are held back, or their write contexts would free.
    for (int host = 0; host < Hosts - 1; host++) begin
      withhold[host] = 1'b1;
      b_hold[host]   = !read;
    end
    for (int host = 0; host < Hosts; host++) begin
      for (int idx = 0; idx < Demand; idx++)
      create(host, op, make_line(host % 4, host * 128 + idx));
      repeat (500) @(posedge clk);
      held = read ? rd_busy[host] : wr_busy[host];
      if (host < Hosts - 1) begin
        check(held == expected[host], $sformatf(
              "withheld host %0d holds %0d contexts, expected %0d", host, held, expected[host]));
      end
    end

    // Let the behaving host finish, then check it and the pool peak
    drain(6000, 1'b1);
    done = 0;
    foreach (descs[seq]) if (descs[seq].host == Hosts - 1 && descs[seq].issued) done++;
    $display("sched: %s peaks at %0d read and %0d write contexts, host %0d issued %0d of %0d",
             scen_name, rd_total_max, wr_total_max, Hosts - 1, done, Demand);
    check(done == Demand, $sformatf("host %0d issued %0d of %0d", Hosts - 1, done, Demand));
    held = read ? rd_busy_max[Hosts-1] : wr_busy_max[Hosts-1];
    check(held == expected[Hosts-1], $sformatf(
          "host %0d peaked at %0d contexts, expected %0d", Hosts - 1, held, expected[Hosts-1]));
    held = read ? rd_total_max : wr_total_max;
    check(held == peak, $sformatf("contexts peaked at %0d, expected %0d", held, peak));

    // Release the withheld contexts before the caps return to their reset values
    apply_reset(5);
    finish_scenario();
  endtask

  // Host 0 takes no responses and parks a write behind a read of host 2 on one line while
  // the share still lets it take a write context, so the write takes a pending place. Host 1
  // takes no responses either and then takes write contexts until the share refuses host 0.
  // The B responses of both are held back, so their write contexts stay busy. Once the read
  // of host 2 has left the line, a read of host 3 to it must issue.
  task automatic run_pending();
    logic [HF_SUB_LINE_W-1:0] line;
    int read_seq;
    int late_seq;
    int start;
    scen = ScenPending;
    scen_name = "pending";
    set_defaults();
    set_ranks();
    rt_cfg.wr_ctx_cap = (HF_WCTX_W + 1)'(WrLimit);
    pct_ar_ready = 100;
    pct_aw_ready = 100;
    pct_w_ready = 100;
    land_min = 600;
    land_max = 600;
    line = make_line(0, 'h300);
    apply_reset(5);
    withhold[0] = 1'b1;
    withhold[1] = 1'b1;
    b_hold[0]   = 1'b1;
    b_hold[1]   = 1'b1;

    // Take host 0 past its kept contexts, then park its write on the line
    for (int idx = 0; idx < 20; idx++) create(0, HF_OP_WR, make_line(1, 'h300 + idx));
    repeat (300) @(posedge clk);
    read_seq = next_seq;
    create(2, HF_OP_RD, line);
    repeat (50) @(posedge clk);
    create(0, HF_OP_WR, line);
    repeat (50) @(posedge clk);
    $display("sched: pending host 0 holds %0d write contexts, %0d free, pending place %0d",
             wr_busy[0], WrLimit - wr_total, u_dut.u_check.host_pend_q[0]);
    check(u_dut.u_check.host_pend_q[0], "the parked write of host 0 took no pending place");

    // Fill with host 1 until the share refuses host 0
    for (int idx = 0; idx < 20; idx++) create(1, HF_OP_WR, make_line(2, 'h300 + idx));
    repeat (300) @(posedge clk);
    $display("sched: pending host 1 holds %0d write contexts, %0d free", wr_busy[1],
             WrLimit - wr_total);
    check(!may_write(0, int'(rt_cfg.wr_ctx_cap), 1'b1),
          "the share still lets host 0 take a write context");

    // Read the line from host 3 once the read of host 2 has left it
    start = cycle;
    while (!descs[read_seq].completed && cycle - start < 2000) @(posedge clk);
    check(descs[read_seq].completed, "the read of host 2 never left the line");
    late_seq = next_seq;
    create(3, HF_OP_RD, line);
    start = cycle;
    while (!descs[late_seq].issued && cycle - start < 2000) @(posedge clk);
    $display("sched: pending read of host 3 %s after %0d cycles",
             descs[late_seq].issued ? "issued" : "still waits", cycle - start);
    check(descs[late_seq].issued, $sformatf(
          "read of host 3 on line %h waited %0d cycles behind the pending write of host 0",
          line,
          cycle - start
          ));

    // Release the withheld contexts before the caps return to their reset values
    apply_reset(5);
    finish_scenario();
  endtask

  // Host 0 sends only reads and host 1 only writes, neither taking responses and host 1's B
  // responses held back, under caps at and above the host part. Each must stop where the share stops a host alone, however
  // large the cap. Caps of 67 and 33 are above the host part of the small build but leave
  // only 3 and 1 in the low bits of its counts.
  task automatic run_wide_caps();
    int rd_caps[3];
    int wr_caps[3];
    int order[$];
    int rd_expect[$];
    int wr_expect[$];
    rd_caps = '{RdLimit + 1, 67, 2 ** (HF_RCTX_W + 1) - 1};
    wr_caps = '{WrLimit + 1, 33, 2 ** (HF_WCTX_W + 1) - 1};
    foreach (rd_caps[round]) begin
      scen = ScenWideCaps;
      scen_name = $sformatf("wide-caps-%0d-%0d", rd_caps[round], wr_caps[round]);
      set_defaults();
      set_ranks();
      rt_cfg.rd_ctx_cap = (HF_RCTX_W + 1)'(rd_caps[round]);
      rt_cfg.wr_ctx_cap = (HF_WCTX_W + 1)'(wr_caps[round]);
      pct_ar_ready = 100;
      pct_aw_ready = 100;
      pct_w_ready = 100;
      apply_reset(5);
      withhold[0] = 1'b1;
      withhold[1] = 1'b1;
      b_hold[1]   = 1'b1;

      // Compute what the share leaves a host alone in its kind
      order.delete();
      order.push_back(0);
      fill_in_turn(RdLimit, RdKeep, RdShareMax, rd_caps[round], order, RdLimit, rd_expect);
      order[0] = 1;
      fill_in_turn(WrLimit, WrKeep, WrShareMax, wr_caps[round], order, WrLimit, wr_expect);

      // Offer more than the host part of each kind, then count the contexts taken
      for (int idx = 0; idx < RdLimit; idx++) create(0, HF_OP_RD, make_line(0, 'h600 + idx));
      for (int idx = 0; idx < WrLimit; idx++) create(1, HF_OP_WR, make_line(1, 'h600 + idx));
      repeat (500) @(posedge clk);
      $display("sched: %s host 0 holds %0d read contexts (share %0d), host 1 %0d write (share %0d)",
               scen_name, rd_busy[0], rd_expect[0], wr_busy[1], wr_expect[0]);
      check(rd_busy[0] == rd_expect[0], $sformatf(
            "read cap %0d: host 0 holds %0d read contexts, expected %0d",
            rd_caps[round],
            rd_busy[0],
            rd_expect[0]
            ));
      check(wr_busy[1] == wr_expect[0], $sformatf(
            "write cap %0d: host 1 holds %0d write contexts, expected %0d",
            wr_caps[round],
            wr_busy[1],
            wr_expect[0]
            ));

      // Release the withheld contexts before the caps return to their reset values
      apply_reset(5);
      finish_scenario();
    end
  endtask

  // A cap of 0 for one kind keeps host 0 from issuing that kind, and in the default build
  // host 2 from issuing partial writes, while host 1 issues every request of the other kind.
  // Raising the cap lets the waiting requests issue.
  task automatic run_cap_zero(bit zero_read);
    localparam int Requests = 6;
    hf_opcode_e stopped_op;
    hf_opcode_e other_op;
    int stopped;
    int other;
    int partial;
    string kind;
    scen = ScenCapZero;
    scen_name = zero_read ? "cap-zero-reads" : "cap-zero-writes";
    set_defaults();
    set_ranks();
    if (zero_read) rt_cfg.rd_ctx_cap = '0;
    else rt_cfg.wr_ctx_cap = '0;
    pct_ar_ready = 100;
    pct_aw_ready = 100;
    pct_w_ready  = 100;
    apply_reset(5);
    stopped_op = zero_read ? HF_OP_RD : HF_OP_WR;
    other_op   = zero_read ? HF_OP_WR : HF_OP_RD;
    kind       = zero_read ? "read" : "write";

    // Queue the stopped kind, the other kind and partial writes on lines of their own
    for (int idx = 0; idx < Requests; idx++) begin
      create(0, stopped_op, make_line(0, 'h700 + idx));
      create(1, other_op, make_line(1, 'h700 + idx));
      if (Hosts > 2 && idx < 2) create(2, HF_OP_WR_PTL, make_line(2, 'h700 + idx));
    end
    repeat (400) @(posedge clk);

    // Count what was issued under the cap
    stopped = 0;
    other   = 0;
    partial = 0;
    foreach (descs[seq]) begin
      if (descs[seq].issued && descs[seq].op == stopped_op) stopped++;
      if (descs[seq].issued && descs[seq].op == other_op) other++;
      if (descs[seq].issued && descs[seq].op == HF_OP_WR_PTL) partial++;
    end
    $display("sched: %s issued %0d stopped, %0d other and %0d partial, %0d %s contexts busy",
             scen_name, stopped, other, partial, zero_read ? rd_total : wr_total, kind);
    check(stopped == 0, $sformatf("host 0 issued %0d requests under a cap of 0", stopped));
    check(other == Requests, $sformatf(
          "host 1 issued %0d of %0d requests of the other kind", other, Requests));
    check(partial == 0, $sformatf("host 2 issued %0d partial writes under a cap of 0", partial));
    check((zero_read ? rd_total : wr_total) == 0, "a context taken under a cap of 0");

    // Raise the cap at a falling edge, away from the flops that compare it
    @(negedge clk);
    rt_cfg.rd_ctx_cap = (HF_RCTX_W + 1)'(Cfg.RdCtxHostCap);
    rt_cfg.wr_ctx_cap = (HF_WCTX_W + 1)'(Cfg.WrCtxHostCap);
    drain(3000, 1'b0);
    finish_scenario();
  endtask

  // Host 0 takes no responses and holds one write context below its kept count, with its B
  // response held back. Its write to a line parks behind a read of host 1 and takes a
  // pending place, which holds a second read of host 1 to the line. The write cap is then
  // lowered to what host 0 holds, so the place must be freed and the second read issue while
  // the first still holds the line. With the cap raised again, the write parks on the second
  // read within its limits and must take a pending place once more, which holds a third
  // read until the write is done.
  task automatic run_cap_lower();
    logic [HF_SUB_LINE_W-1:0] line;
    int held;
    int first_seq;
    int second_seq;
    int third_seq;
    int write_seq;
    int start;
    string state;
    scen = ScenCapLower;
    scen_name = "cap-lower";
    set_defaults();
    set_ranks();
    rt_cfg.wr_ctx_cap = (HF_WCTX_W + 1)'(WrLimit);
    pct_ar_ready = 100;
    pct_aw_ready = 100;
    pct_w_ready = 100;
    land_min = 600;
    land_max = 600;
    line = make_line(0, 'h300);
    held = WrKeep - 1;
    apply_reset(5);
    withhold[0] = 1'b1;
    b_hold[0]   = 1'b1;

    // Hold write contexts below the kept count, then park a write behind a read. Only the
    // first writes keep their B responses back, so the parked write can finish.
    for (int idx = 0; idx < held; idx++) create(0, HF_OP_WR, make_line(1, 'h300 + idx));
    repeat (100) @(posedge clk);
    b_hold[0] = 1'b0;
    first_seq = next_seq;
    create(1, HF_OP_RD, line);
    repeat (50) @(posedge clk);
    write_seq = next_seq;
    create(0, HF_OP_WR, line);
    repeat (50) @(posedge clk);
    second_seq = next_seq;
    create(1, HF_OP_RD, line);
    repeat (50) @(posedge clk);
    state = descs[second_seq].issued ? "issued" : "waits";
    $display("sched: %s host 0 holds %0d write contexts, pending place %0d, second read %s",
             scen_name, wr_busy[0], u_dut.u_check.host_pend_q[0], state);
    check(wr_busy[0] == held && descs[first_seq].issued, "host 0 or the first read not set up");
    check(u_dut.u_check.host_pend_q[0], "the parked write of host 0 took no pending place");
    check(!descs[second_seq].issued, "the second read passed the pending write");

    // Lower the cap at a falling edge to what host 0 holds
    @(negedge clk);
    rt_cfg.wr_ctx_cap = (HF_WCTX_W + 1)'(held);
    start = cycle;
    while (u_dut.u_check.host_pend_q[0] && cycle - start < 20) @(posedge clk);
    check(!u_dut.u_check.host_pend_q[0], "a lowered cap left the pending place with host 0");
    while (!descs[second_seq].issued && cycle - start < 100) @(posedge clk);
    state = descs[second_seq].issued ? "issued" : "still waits";
    $display("sched: %s pending place freed, second read %s %0d cycles after the cap fell",
             scen_name, state, cycle - start);
    check(descs[second_seq].issued && !descs[first_seq].completed,
          "the second read did not issue beside the first once the place was freed");
    check(!descs[write_seq].issued, "the write issued at its cap");

    // Raise the cap, then let the write park again when the first read leaves the line
    @(negedge clk);
    rt_cfg.wr_ctx_cap = (HF_WCTX_W + 1)'(WrLimit);
    start = cycle;
    while (!descs[first_seq].completed && cycle - start < 2000) @(posedge clk);
    start = cycle;
    while (!u_dut.u_check.host_pend_q[0] && cycle - start < 50) @(posedge clk);
    state = u_dut.u_check.host_pend_q[0] ? "with" : "without";
    $display("sched: %s first read left the line, write parked %s a pending place", scen_name,
             state);
    check(descs[first_seq].completed && !descs[second_seq].completed,
          "the reads did not leave the line in order");
    check(u_dut.u_check.host_pend_q[0], "the write took no pending place within its limits");

    // A third read waits for the write, then the line drains
    third_seq = next_seq;
    create(1, HF_OP_RD, line);
    repeat (50) @(posedge clk);
    check(!descs[third_seq].issued, "the third read passed the pending write");
    drain(4000, 1'b0);
    check(
        descs[write_seq].axi_done && descs[third_seq].axi_done &&
          descs[third_seq].axi_cycle > descs[write_seq].axi_cycle,
        "the third read reached AXI before the write");

    // Release the withheld contexts before the caps return to their reset values
    apply_reset(5);
    finish_scenario();
  endtask

  function automatic int count_issued(int host);
    int count;
    count = 0;
    foreach (descs[seq]) if (descs[seq].host == host && descs[seq].issued) count++;
    return count;
  endfunction

  // The first half of the hosts are closed and take no responses, and each sends more
  // requests of one kind than the share lets one host hold. Each must stop at exactly its
  // kept contexts, which for writes stay busy because their B responses are held back. The
  // open hosts then arrive one after another, their contexts freed only after the last has
  // arrived, and each must reach what the share leaves it. Once the open
  // hosts are done, the closed hosts open one after another, and each must take what the
  // share then gives it, which for the first is more than its kept contexts.
  task automatic run_closed(hf_opcode_e op);
    localparam int Stage = 400;
    bit read;
    string kind;
    int limit;
    int keep;
    int demand;
    int closed_hosts;
    int held[Hosts];
    int owed[Hosts];
    bit open[Hosts];
    int order[$];
    int expected[$];
    int busy;
    int most;
    int start;
    bit done;
    scen = ScenClosed;
    read = op == HF_OP_RD;
    kind = read ? "read" : "write";
    scen_name = read ? "closed-reads" : "closed-writes";
    set_defaults();
    set_ranks();
    limit = read ? RdLimit : WrLimit;
    keep = read ? RdKeep : WrKeep;
    demand = (read ? RdShareMax : WrShareMax) + 2;
    closed_hosts = Hosts / 2;

    // Caps of the whole host part, so that only the share stops a host
    rt_cfg.rd_ctx_cap = (HF_RCTX_W + 1)'(RdLimit);
    rt_cfg.wr_ctx_cap = (HF_WCTX_W + 1)'(WrLimit);
    pct_ar_ready = 100;
    pct_aw_ready = 100;
    pct_w_ready = 100;
    // Free the open hosts' contexts only after the last open host has arrived
    free_min = (Hosts / 2 + 2) * Stage;
    free_max = free_min;
    most = read ? RdShareMax : WrShareMax;
    for (int host = 0; host < closed_hosts; host++) begin
      open_plan[host] = 1'b0;
      withhold[host]  = 1'b1;
    end
    for (int host = 0; host < Hosts; host++) b_hold[host] = !read;
    apply_reset(5);

    // Fill the closed hosts together
    foreach (held[host]) begin
      held[host] = 0;
      owed[host] = 0;
      open[host] = open_plan[host];
    end
    for (int host = 0; host < closed_hosts; host++) order.push_back(host);
    fill_from(held, owed, open, limit, keep, most, limit, order, demand, expected);
    $display("sched: %s closed hosts 0 to %0d send %0d each, expected %s contexts %s", scen_name,
             closed_hosts - 1, demand, kind, list_text(expected));
    for (int host = 0; host < closed_hosts; host++) begin
      for (int idx = 0; idx < demand; idx++)
      create(host, op, make_line(host % 4, host * 128 + idx));
    end
    repeat (Stage) @(posedge clk);
    foreach (order[idx]) begin
      busy = read ? rd_busy[order[idx]] : wr_busy[order[idx]];
      check(busy == expected[idx] && busy == keep, $sformatf(
            "closed host %0d holds %0d %s contexts, expected its kept %0d",
            order[idx],
            busy,
            kind,
            keep
            ));
    end

    // Fill the open hosts one after another
    order.delete();
    for (int host = closed_hosts; host < Hosts; host++) order.push_back(host);
    fill_from(held, owed, open, limit, keep, most, limit, order, demand, expected);
    $display("sched: %s open hosts %0d to %0d send %0d each, expected %s contexts %s", scen_name,
             closed_hosts, Hosts - 1, demand, kind, list_text(expected));
    foreach (order[idx]) begin
      for (int seq = 0; seq < demand; seq++) begin
        create(order[idx], op, make_line(order[idx] % 4, order[idx] * 128 + seq));
      end
      repeat (Stage) @(posedge clk);
      busy = read ? rd_busy[order[idx]] : wr_busy[order[idx]];
      check(
          busy == expected[idx], $sformatf(
          "open host %0d holds %0d %s contexts, expected %0d", order[idx], busy, kind, expected[idx]
          ));
    end
    for (int host = 0; host < closed_hosts; host++) begin
      busy = read ? rd_busy[host] : wr_busy[host];
      check(busy == keep, $sformatf(
            "closed host %0d holds %0d %s contexts beside the open hosts, expected %0d",
            host,
            busy,
            kind,
            keep
            ));
    end

    // Free the open hosts' contexts now and let them finish
    foreach (free_r_q[idx]) free_r_q[idx].due = cycle;
    for (int host = closed_hosts; host < Hosts; host++) release_b(host);
    free_min = 0;
    free_max = 30;
    start = cycle;
    do begin
      @(posedge clk);
      done = 1'b1;
      for (int host = closed_hosts; host < Hosts; host++) begin
        if (rd_busy[host] != 0 || wr_busy[host] != 0 || count_issued(host) != demand) done = 1'b0;
      end
    end while (!done && cycle - start < 6000);
    $display("sched: %s open hosts finished after %0d cycles", scen_name, cycle - start);
    check(done, "the open hosts did not finish their requests");
    for (int host = closed_hosts; host < Hosts; host++) begin
      held[host] = 0;
      owed[host] = 0;
    end

    // Open the closed hosts one after another
    for (int host = 0; host < closed_hosts; host++) begin
      open[host] = 1'b1;
      order.delete();
      order.push_back(host);
      fill_from(held, owed, open, limit, keep, most, limit, order, demand, expected);
      open_plan[host] = 1'b1;
      repeat (Stage) @(posedge clk);
      busy = read ? rd_busy[host] : wr_busy[host];
      $display("sched: %s host %0d opened and holds %0d %s contexts, expected %0d", scen_name,
               host, busy, kind, expected[0]);
      check(busy == expected[0], $sformatf(
            "opened host %0d holds %0d %s contexts, expected %0d", host, busy, kind, expected[0]));
      if (host == 0) begin
        check(busy > keep, $sformatf(
              "host 0 took no more than its kept %0d %s contexts once open", keep, kind));
      end
    end

    // Release the withheld contexts before the caps return to their reset values
    apply_reset(5);
    finish_scenario();
  endtask

  // Host 0 takes no responses, so its completions wait, while its B responses arrive as
  // usual. It must issue exactly the most writes a host may be owed, closed on no more than
  // its kept contexts at a time, and then hold no write context. The other hosts then arrive
  // one after another with their B responses held back and must find every write context
  // of the host part that the share does not keep for host 0. Once host 0 takes its
  // responses again, it must issue the rest of its writes.
  task automatic run_owed(bit open0);
    localparam int Stage = 600;
    int demand;
    int held[Hosts];
    int owed[Hosts];
    bit open[Hosts];
    int order[$];
    int expected[$];
    int expected_others;
    int others;
    int issued;
    int start;
    scen = ScenOwed;
    scen_name = open0 ? "owed-open" : "owed-closed";
    set_defaults();
    set_ranks();
    rt_cfg.rd_ctx_cap = (HF_RCTX_W + 1)'(RdLimit);
    rt_cfg.wr_ctx_cap = (HF_WCTX_W + 1)'(WrLimit);
    pct_ar_ready = 100;
    pct_aw_ready = 100;
    pct_w_ready = 100;
    open_plan[0] = open0;
    withhold[0] = 1'b1;
    apply_reset(5);

    // Send host 0 more writes than it may be owed
    demand = WrShareMax + 4;
    for (int idx = 0; idx < demand; idx++) create(0, HF_OP_WR, make_line(1, 'h800 + idx));
    repeat (Stage) @(posedge clk);
    issued = count_issued(0);
    $display(
        "sched: %s host 0 issued %0d of %0d writes, is owed %0d, peaked at %0d write contexts and holds %0d",
        scen_name, issued, demand, wr_owed[0], wr_busy_max[0], wr_busy[0]);
    check(issued == WrShareMax && wr_owed[0] == WrShareMax, $sformatf(
          "host 0 issued %0d writes and is owed %0d, expected %0d", issued, wr_owed[0], WrShareMax
          ));
    check(wr_busy[0] == 0, $sformatf(
          "host 0 holds %0d write contexts after its B responses", wr_busy[0]));
    if (!open0) begin
      check(wr_busy_max[0] > 0 && wr_busy_max[0] <= WrKeep, $sformatf(
            "closed host 0 peaked at %0d write contexts, kept %0d", wr_busy_max[0], WrKeep));
    end
    check(int'(u_dut.u_ctx.wr_owed_q[0]) == WrShareMax && int'(u_dut.u_ctx.wr_count_q[0]) == 0,
          $sformatf(
          "scheduler counts host 0 owed %0d and busy %0d",
          u_dut.u_ctx.wr_owed_q[0],
          u_dut.u_ctx.wr_count_q[0]
          ));

    // Fill the other hosts one after another
    foreach (held[host]) begin
      held[host] = 0;
      owed[host] = 0;
      open[host] = open_plan[host];
    end
    owed[0] = WrShareMax;
    for (int host = 1; host < Hosts; host++) order.push_back(host);
    fill_from(held, owed, open, WrLimit, WrKeep, WrShareMax, WrLimit, order, WrLimit, expected);
    expected_others = 0;
    foreach (expected[idx]) expected_others += expected[idx];
    $display("sched: %s hosts 1 to %0d send %0d writes each, expected write contexts %s",
             scen_name, Hosts - 1, WrLimit, list_text(expected));
    foreach (order[idx]) begin
      b_hold[order[idx]] = 1'b1;
      for (int seq = 0; seq < WrLimit; seq++) begin
        create(order[idx], HF_OP_WR, make_line(order[idx] % 4, order[idx] * 128 + seq));
      end
      repeat (Stage) @(posedge clk);
      check(wr_busy[order[idx]] == expected[idx], $sformatf(
            "host %0d holds %0d write contexts, expected %0d",
            order[idx],
            wr_busy[order[idx]],
            expected[idx]
            ));
    end
    others = wr_total - wr_busy[0];
    $display("sched: %s hosts 1 to %0d hold %0d write contexts of %0d, %0d left",
             scen_name, Hosts - 1, others, WrLimit, WrLimit - others);
    check(others == expected_others, $sformatf(
          "the other hosts hold %0d write contexts, expected %0d", others, expected_others));
    if ((Hosts - 1) * WrShareMax >= WrLimit - WrKeep) begin
      check(others == WrLimit - WrKeep, $sformatf(
            "the other hosts hold %0d write contexts, not all %0d left beside host 0's kept ones",
            others,
            WrLimit - WrKeep
            ));
    end

    // Let host 0 take its responses, then release the others
    withhold[0] = 1'b0;
    start = cycle;
    while (count_issued(0) < demand && cycle - start < 2000) @(posedge clk);
    $display("sched: %s host 0 issued its last writes %0d cycles after its responses resumed",
             scen_name, cycle - start);
    check(count_issued(0) == demand, $sformatf(
          "host 0 issued %0d of %0d writes once its completions left", count_issued(0), demand));
    for (int host = 1; host < Hosts; host++) release_b(host);
    drain(4000, 1'b0);
    finish_scenario();
  endtask

  // Retire one host in abort mode and one in drain mode under random traffic
  // on a few hot lines, so that parked heads and pending places are removed
  task automatic run_retire(int abort_host, int drain_host);
    int start;
    int emptied;
    bit busy;
    scen = ScenRetire;
    scen_name = "retire";
    set_defaults();
    set_ranks();
    pct_disc_ready = 60;
    pct_rd = 40;
    pct_wr = 35;
    land_min = 20;
    land_max = 90;
    // Keep write contexts busy about as long as reads, so that closed hosts reach their kept
    // contexts of both kinds
    bresp_max = 60;
    for (int idx = 0; idx < 3; idx++) line_set.push_back(make_line(0, idx));
    for (int idx = 0; idx < 3; idx++) line_set.push_back(make_line(1, 40 + idx));
    open_churn = 1'b1;
    apply_reset(5);
    for (int host = 0; host < Hosts; host++) gen_on[host] = 1'b1;
    repeat (3000) @(posedge clk);

    // Retire while the aborted host's parked write holds a pending place, so that the
    // removal of such a head is tested
    start = cycle;
    while (!u_dut.u_check.host_pend_q[abort_host] && cycle - start < 4000) @(posedge clk);
    $display("sched: retire host %0d in abort mode and host %0d in drain mode at cycle %0d",
             abort_host, drain_host, cycle);
    drain_plan[drain_host] = 1'b1;
    retire_plan[abort_host] = 1'b1;
    retire_plan[drain_host] = 1'b1;
    gen_on[abort_host] = 1'b0;
    gen_on[drain_host] = 1'b0;
    start = cycle;

    // Wait until neither host has a descriptor left in its queue
    emptied = -1;
    while (emptied < 0 && cycle - start < 3000) begin
      @(posedge clk);
      busy = 1'b0;
      foreach (live_q[abort_host][idx]) if (!descs[live_q[abort_host][idx]].issued) busy = 1'b1;
      foreach (live_q[drain_host][idx]) if (!descs[live_q[drain_host][idx]].issued) busy = 1'b1;
      if (pending_q[abort_host].size() != 0 || pending_q[drain_host].size() != 0) busy = 1'b1;
      if (!busy) emptied = cycle;
    end
    check(emptied >= 0, "retiring queues never emptied");
    $display("sched: queues empty after %0d cycles, removed %0d (%0d writes) and %0d (%0d writes)",
             emptied - start, discarded[abort_host], discarded_writes[abort_host],
             discarded[drain_host], discarded_writes[drain_host]);
    check(discarded[abort_host] > 0 && discarded_writes[abort_host] > 0, "abort removed no writes");
    check(discarded[drain_host] > 0 && discarded_writes[drain_host] == 0,
          "drain mode removed writes or nothing");

    // The other hosts run on, then the two ports come back
    repeat (1000) @(posedge clk);
    retire_plan[abort_host] = 1'b0;
    retire_plan[drain_host] = 1'b0;
    drain_plan[drain_host] = 1'b0;
    gen_on[abort_host] = 1'b1;
    gen_on[drain_host] = 1'b1;
    repeat (1500) @(posedge clk);
    check_churn();
    drain(4000, 1'b0);
    finish_scenario();
  endtask

  // Grant shares by QoS class under saturation
  task automatic run_weights();
    int total;
    int class_total[HF_QOS_CLASSES];
    int weight_sum;
    scen = ScenWeights;
    scen_name = "weights";
    set_defaults();
    set_ranks();
    pct_ar_ready = 100;
    pct_gnt = 100;
    land_min = 10;
    land_max = 20;
    unmatch_max = 0;
    free_max = 2;
    for (int host = 0; host < Hosts; host++) begin
      rt_cfg.qos_class[host] = HF_QOS_W'(host / 2);
      for (int idx = 0; idx < 4; idx++) line_set.push_back(make_line(0, host * 64 + idx));
    end
    apply_reset(5);
    for (int host = 0; host < Hosts; host++) gen_on[host] = 1'b1;
    repeat (300) @(posedge clk);
    measure_on = 1;
    repeat (4000) @(posedge clk);
    measure_on = 0;
    total = 0;
    weight_sum = 0;
    foreach (class_total[cls]) class_total[cls] = 0;
    for (int host = 0; host < Hosts; host++) begin
      total += issue_count[host];
      class_total[host/2] += issue_count[host];
      weight_sum += int'(rt_cfg.class_weight[rt_cfg.qos_class[host]]);
    end
    for (int cls = 0; cls < HF_QOS_CLASSES; cls++) begin
      real share;
      real expected;
      share = real'(class_total[cls]) / real'(total);
      expected = 2.0 * real'(rt_cfg.class_weight[cls]) / real'(weight_sum);
      $display("sched: class %0d weight %0d share %.3f expected %.3f", cls,
               rt_cfg.class_weight[cls], share, expected);
      check(share > expected * 0.85 - 0.01 && share < expected * 1.15 + 0.01, $sformatf(
            "class %0d share %.3f, expected %.3f", cls, share, expected));
    end
    drain(2000, 1'b0);
    finish_scenario();
  endtask

  // Commands per cycle with saturating hosts on random lines
  task automatic run_rate(int hosts, real floor);
    real rate;
    scen = (hosts == 1) ? ScenRate1 : ScenRate8;
    scen_name = (hosts == 1) ? "rate1" : "rate8";
    set_defaults();
    set_ranks();
    pct_ar_ready = 100;
    pct_aw_ready = 100;
    pct_w_ready = 100;
    pct_gnt = 100;
    land_min = 10;
    land_max = 30;
    unmatch_max = 0;
    free_max = 4;
    bresp_max = 10;
    pct_rd = 67;
    pct_wr = 33;
    for (int idx = 0; idx < 4096; idx++) line_set.push_back(make_line(idx % 4, idx * 7));
    apply_reset(5);
    for (int host = 0; host < hosts; host++) gen_on[host] = 1'b1;
    repeat (300) @(posedge clk);
    measure_on = 1;
    repeat (4000) @(posedge clk);
    measure_on = 0;
    rate = real'(axi_cmds) / 4000.0;
    $display("sched: %0d host(s) saturating: %.3f commands per cycle", hosts, rate);
    check(rate >= floor, $sformatf("issue rate %.3f below %.2f", rate, floor));
    drain(2000, 1'b0);
    finish_scenario();
  endtask

  // Count writes that reach the encoder while an injection is armed
  always @(posedge clk) begin
    if (inj_hit && wr_issue_valid && wr_issue_line[HF_SUB_LINE_W-1-:HF_RANK_W] == rt_cfg.inj.rank) begin
      inj_writes++;
    end
  end

  // Injection into a device number past the last device, which matches no write
  task automatic run_inject();
    scen = ScenInject;
    scen_name = "inject";
    set_defaults();
    set_ranks();
    apply_reset(5);
    for (int dev = HF_DEVICES; dev < 2 ** HF_DEV_W; dev++) begin
      rt_cfg.inj.rank = HF_RANK_W'(dev % 4);
      rt_cfg.inj.dev = HF_DEV_W'(dev);
      rt_cfg.inj.pattern = {$urandom(), $urandom()} | HF_INJ_W'(1);
      inj_writes = 0;
      inj_hit = 1'b1;
      for (int host = 0; host < 4; host++) begin
        create(host, HF_OP_WR, make_line(dev % 4, 'h40 + host));
        create(host + 4, HF_OP_WR_PTL, make_line(dev % 4, 'h50 + host));
      end
      drain(2000, 1'b0);
      inj_hit = 1'b0;
      $display("sched: device %0d armed on rank %0d over %0d writes", dev, dev % 4, inj_writes);
      check(inj_writes >= 8, $sformatf("only %0d writes while device %0d was armed", inj_writes, dev
            ));
    end
    finish_scenario();
  endtask

  initial begin
    void'($urandom(Seed));
    inj_hit = 1'b0;
    inj_writes = 0;
    rs_init();
    cycle = 0;
    passed = 0;
    failed = 0;
    next_seq = 0;
    for (int host = 0; host < Hosts; host++) next_tag[host] = '0;
    rst_n = 1'b0;
    env_on = 1'b0;
    reset_left = 0;
    rt_cfg = hf_default_rt_cfg(Cfg);
    rank = '0;
    host_retire = '0;
    host_drain = '0;
    host_open = '1;
    disc_ready = '1;
    drive_idle();
    clear_model();
    @(negedge clk);
    rs_selftest();

    $display("sched: %0d hosts on %0d read and %0d write contexts, %0d and %0d kept back", Hosts,
             RdCtx, WrCtx, Cfg.RdCtxRsv, Cfg.WrCtxRsv);

    // Compare the bounds that size the return buffer with the share
    $display("sched: each host keeps %0d read and %0d write contexts and holds at most %0d and %0d",
             RdKeep, WrKeep, RdShareMax, WrShareMax);
    check(int'(hf_rd_ctx_host_keep(Cfg)) == RdKeep && int'(hf_wr_ctx_host_keep(Cfg)) == WrKeep,
          "kept contexts in hf_pkg differ from the share");
    check(int'(hf_rd_ctx_host_max(Cfg)) == RdShareMax && int'(hf_wr_ctx_host_max(Cfg
          )) == WrShareMax, "per-host maximum in hf_pkg differs from the share");

    run_random();
`ifdef HF_SCHED_SMALL
    run_wide_caps();
    run_keep("keep-writes", HF_OP_WR, int'(Cfg.RdCtxHostCap), int'(Cfg.WrCtxHostCap));
    run_keep("keep-reads", HF_OP_RD, 2 ** (HF_RCTX_W + 1) - 1, 2 ** (HF_WCTX_W + 1) - 1);
    run_cap_zero(1'b1);
    run_cap_zero(1'b0);
    run_cap_lower();
    run_closed(HF_OP_RD);
    run_closed(HF_OP_WR);
    run_owed(1'b0);
    run_owed(1'b1);
`else
    run_dr3();
    run_dr2();
    run_withhold("withhold", 1);
    run_withhold("withhold4", 4);
    run_caps("caps", int'(Cfg.RdCtxHostCap), int'(Cfg.WrCtxHostCap), 3, 40);
    run_caps("share", RdLimit, WrLimit, 2, 70);
    run_keep("keep-writes", HF_OP_WR, int'(Cfg.RdCtxHostCap), int'(Cfg.WrCtxHostCap));
    run_keep("keep-reads", HF_OP_RD, 2 ** (HF_RCTX_W + 1) - 1, 2 ** (HF_WCTX_W + 1) - 1);
    run_pending();
    run_wide_caps();
    run_cap_zero(1'b1);
    run_cap_zero(1'b0);
    run_cap_lower();
    run_closed(HF_OP_RD);
    run_closed(HF_OP_WR);
    run_owed(1'b0);
    run_owed(1'b1);
    parked_drops  = 0;
    pending_drops = 0;
    run_retire(2, 5);
    run_retire(7, 0);
    $display("sched: %0d removed heads were parked, %0d held a pending place", parked_drops,
             pending_drops);
    check(parked_drops > 0 && pending_drops > 0, "no parked or pending head removed");
    run_weights();
    run_rate(8, 0.95);
    run_rate(1, 0.90);
    run_inject();
`endif

    $display("sched: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "sched: failures");
    $finish;
  end

endmodule
