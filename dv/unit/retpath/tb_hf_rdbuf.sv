// Read return buffer unit test

module tb_hf_rdbuf;
  import hf_pkg::*;
  import retpath_tb_pkg::*;

  localparam hf_cfg_t Cfg = HF_CFG_DEFAULT;
  localparam int NumHosts = Cfg.NumHosts;
  localparam int NumSlots = Cfg.RdCtx;
  localparam int NumWctx = Cfg.WrCtx;
  localparam int RunCycles = 12000;
  localparam int ResetAt = 2800;
  localparam int DrainLimit = 4000;
  localparam int MaxErrors = 20;
  localparam int SlowFrom = 1000;
  localparam int SlowTo = 4000;
  localparam int StalledHost = 2;
  localparam int DiscFrom = 5000;
  localparam int DiscTo = 8000;
  localparam int DiscHostA = 3;
  localparam int DiscHostB = 6;
  localparam int FullHost = 5;
  localparam int FillLimit = 4000;

  // Most read and write contexts one host can hold on a subchannel
  // Past its kept contexts a host needs more free than it holds, which stops it
  // at half the host part, and it must leave the kept contexts of the others.
  function automatic int share_bound(int limit);
    int keep;
    int half;
    int rest;
    keep = (limit + NumHosts) / (2 * NumHosts);
    half = (limit + 1) / 2;
    rest = limit - (NumHosts - 1) * keep;
    if (rest < half) half = rest;
    return (half > keep) ? half : keep;
  endfunction

  localparam int ReadyFill = share_bound(Cfg.RdCtx - Cfg.RdCtxRsv);
  localparam int CplFill = share_bound(Cfg.WrCtx - Cfg.WrCtxRsv);

  typedef struct {
    hf_desc_t desc;
    int       push_cycle;
  } disc_item_t;

  typedef enum int {
    CtxFree,
    CtxIssued,
    CtxReturned,
    CtxUnmatched
  } ctx_st_e;

  // Read context as the testbench sees it
  typedef struct {
    ctx_st_e     st;
    hf_rd_meta_t meta;
    line_t       line;
    int          issue_cycle;
    int          ret_cycle;
    int          free_cycle;
  } rctx_t;

  typedef struct {
    ctx_st_e                  st;
    hf_wr_meta_t              meta;
    logic                     err;
    int                       issue_cycle;
    int                       ret_cycle;
    logic [HF_SUB_LINE_W-1:0] line_addr;
    bit                       skip_plan;
    bit                       locked;
    int                       unlock_due;
  } wctx_t;

  // Expected background completion
  typedef struct {
    int          due;
    hf_bg_done_t done;
  } bg_exp_t;

  typedef struct {
    int ctx;
    int due;
  } event_t;

  // Expected response, copied at R or B so a reused context cannot change it
  typedef struct {
    int          ctx;
    hf_rd_meta_t rd_meta;
    hf_wr_meta_t wr_meta;
    line_t       line;
    logic        err;
    bit          freed;
    bit          retired;
  } expect_t;

  logic clk;
  logic rst_ni;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  logic r_valid;
  hf_axi_r_t r;
  logic r_ready;
  logic b_valid;
  hf_axi_b_t b;
  logic b_ready;
  logic rd_issue_valid;
  logic [HF_RCTX_W-1:0] rd_issue_ctx;
  hf_rd_meta_t rd_issue_meta;
  logic wr_issue_valid;
  logic [HF_WCTX_W-1:0] wr_issue_ctx;
  hf_wr_meta_t wr_issue_meta;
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
  logic [1:0] done_valid;
  logic [1:0][HF_ENTRY_W-1:0] done_entry;
  logic [1:0][HF_HOST_W-1:0] done_host;
  logic drop_valid;
  logic [HF_ENTRY_W-1:0] drop_entry;
  logic [HF_HOST_W-1:0] drop_host;
  logic [NumHosts-1:0] sw_req;
  logic disc_valid;
  hf_desc_t disc;
  logic [NumHosts-1:0] disc_ready;
  logic [NumHosts-1:0] host_retire;
  logic sw_gnt_valid;
  logic [HF_HOST_W-1:0] sw_gnt_host;
  logic sw_rsp_valid;
  hf_int_rsp_t sw_rsp;
  logic rmw_valid;
  hf_rmw_item_t rmw_item;
  logic rmw_ready;
  logic rec_valid;
  hf_corr_rec_t rec;
  logic wr_err_valid;
  logic [HF_HOST_W-1:0] wr_err_host;
  int exp_wr_err[$];
  int wr_errs;
  logic [HF_SUB_LINE_W-1:0] wr_issue_line;
  logic wctx_bg_unmatch_valid;
  logic [HF_WCTX_W-1:0] wctx_bg_unmatch_id;
  logic wctx_held_valid;
  logic [HF_WCTX_W-1:0] wctx_held_id;
  event_t exp_held[$];
  logic rmw_failed_only;
  logic skip_valid;
  hf_bg_done_t skip;
  logic skip_ready;
  logic bg_unlock_valid;
  logic [HF_WCTX_W-1:0] bg_unlock_wctx;
  logic bg_done_valid;
  hf_bg_done_t bg_done;
  bg_exp_t exp_bg_done[$];
  bit skip_taken;
  event_t exp_bg_unmatch[$];
  int bg_writes;
  int bg_dones;
  int bg_skips;
  int bg_unlocks;
  int failed_only_merges;

  hf_rdbuf #(
      .Cfg(Cfg)
  ) dut (
      .clk_i                  (clk),
      .rst_ni                 (rst_ni),
      .r_valid_i              (r_valid),
      .r_i                    (r),
      .r_ready_o              (r_ready),
      .b_valid_i              (b_valid),
      .b_i                    (b),
      .b_ready_o              (b_ready),
      .rd_issue_valid_i       (rd_issue_valid),
      .rd_issue_ctx_i         (rd_issue_ctx),
      .rd_issue_meta_i        (rd_issue_meta),
      .wr_issue_valid_i       (wr_issue_valid),
      .wr_issue_ctx_i         (wr_issue_ctx),
      .wr_issue_meta_i        (wr_issue_meta),
      .wr_issue_line_i        (wr_issue_line),
      .rctx_unmatch_valid_o   (rctx_unmatch_valid),
      .rctx_unmatch_id_o      (rctx_unmatch_id),
      .rctx_free_valid_o      (rctx_free_valid),
      .rctx_free_id_o         (rctx_free_id),
      .wctx_unmatch_valid_o   (wctx_unmatch_valid),
      .wctx_unmatch_id_o      (wctx_unmatch_id),
      .wctx_bg_unmatch_valid_o(wctx_bg_unmatch_valid),
      .wctx_bg_unmatch_id_o   (wctx_bg_unmatch_id),
      .wctx_held_valid_o      (wctx_held_valid),
      .wctx_held_id_o         (wctx_held_id),
      .wctx_free_valid_o      (wctx_free_valid),
      .wctx_free_id_o         (wctx_free_id),
      .cpl_sent_valid_o       (cpl_sent_valid),
      .cpl_sent_host_o        (cpl_sent_host),
      .done_valid_o           (done_valid),
      .done_entry_o           (done_entry),
      .done_host_o            (done_host),
      .disc_valid_i           (disc_valid),
      .disc_i                 (disc),
      .disc_ready_o           (disc_ready),
      .host_retire_i          (host_retire),
      .drop_valid_o           (drop_valid),
      .drop_entry_o           (drop_entry),
      .drop_host_o            (drop_host),
      .sw_req_o               (sw_req),
      .sw_gnt_valid_i         (sw_gnt_valid),
      .sw_gnt_host_i          (sw_gnt_host),
      .sw_rsp_valid_o         (sw_rsp_valid),
      .sw_rsp_o               (sw_rsp),
      .rmw_valid_o            (rmw_valid),
      .rmw_o                  (rmw_item),
      .rmw_failed_only_o      (rmw_failed_only),
      .rmw_ready_i            (rmw_ready),
      .skip_valid_i           (skip_valid),
      .skip_i                 (skip),
      .skip_ready_o           (skip_ready),
      .bg_unlock_valid_i      (bg_unlock_valid),
      .bg_unlock_wctx_i       (bg_unlock_wctx),
      .bg_done_valid_o        (bg_done_valid),
      .bg_done_o              (bg_done),
      .rec_valid_o            (rec_valid),
      .rec_o                  (rec),
      .wr_err_valid_o         (wr_err_valid),
      .wr_err_host_o          (wr_err_host)
  );

  // Model state
  rng_t rng;
  rctx_t rctx[NumSlots];
  wctx_t wctx[NumWctx];
  int host_reads[NumHosts];
  // Busy write contexts and writes whose completion has not left, per host
  int host_writes[NumHosts];
  int host_owed[NumHosts];
  int avail[NumHosts];
  expect_t exp_read[NumHosts][$];
  expect_t exp_cpl[NumHosts][$];
  expect_t exp_merge[$];
  event_t exp_runmatch[$];
  event_t exp_wunmatch[$];
  int gnt_hist[2];
  int cycle;
  int passed;
  int failed;
  int last_rfree;
  // Host write whose B is seen in this cycle, which must free its context now
  int b_host_ctx;
  // Host of the completion reported sent in the previous cycle, or -1
  int cpl_sent_prev;
  int cpl_sent_count;
  // Removed heads whose entries are due on the drop port
  event_t exp_drop[$];
  hf_desc_t drop_desc[$];
  int drops_seen;
  int responses;
  int merges;
  int lines_by_state[4];
  int records;
  int retired_skips;
  int r_stall_cycles;
  // R beat waiting for r_ready, booked when it is taken
  bit r_held;
  expect_t r_pending;
  logic [HF_TAG_W-1:0] next_tag;
  logic [HF_ENTRY_W-1:0] next_entry;
  bit traffic_on;
  bit force_issue;
  int unsigned grant_percent;
  bit stall_host;
  int ready_peak;
  bit disc_on;
  disc_item_t exp_disc[NumHosts][$];
  bit disc_hist[2];
  int disc_granted[NumHosts];
  int discs_sent;
  int discs_back;
  int disc_full_seen;
  bit fill_on;

  function automatic void fail(string msg);
    failed++;
    if (failed <= MaxErrors) $display("[%0d] ERROR %s", cycle, msg);
  endfunction

  function automatic void check(bit ok, string msg);
    if (ok) passed++;
    else fail(msg);
  endfunction

  function automatic void model_reset();
    for (int i = 0; i < NumSlots; i++) rctx[i].st = CtxFree;
    for (int i = 0; i < NumWctx; i++) begin
      wctx[i].st     = CtxFree;
      wctx[i].locked = 1'b0;
    end
    for (int h = 0; h < NumHosts; h++) begin
      host_reads[h]  = 0;
      host_writes[h] = 0;
      host_owed[h]   = 0;
      avail[h]       = 0;
      exp_read[h].delete();
      exp_cpl[h].delete();
    end
    exp_merge.delete();
    exp_runmatch.delete();
    exp_wunmatch.delete();
    exp_bg_done.delete();
    exp_bg_unmatch.delete();
    exp_held.delete();
    bg_writes = 0;
    gnt_hist[0] = -1;
    gnt_hist[1] = -1;
    disc_hist[0] = 1'b0;
    disc_hist[1] = 1'b0;
    for (int h = 0; h < NumHosts; h++) begin
      exp_disc[h].delete();
      disc_granted[h] = 0;
    end
    last_rfree = -1;
    b_host_ctx = -1;
    cpl_sent_prev = -1;
    exp_drop.delete();
    drop_desc.delete();
    r_held = 1'b0;
  endfunction

  function automatic hf_layout_t pick_layout();
    hf_layout_t  layout;
    int unsigned pick;
    pick = rng_below(rng, 100);
    layout.dev = HF_DEV_W'(rng_below(rng, HF_DEVICES));
    if (pick < 70) layout = '{mode: HF_LAYOUT_NORMAL, dev: '0};
    else if (pick < 85) layout.mode = HF_LAYOUT_DEGRADED;
    else layout.mode = HF_LAYOUT_SPARED;
    return layout;
  endfunction

  // Contexts a host may hold and writes it may be owed, the most of all while
  // its queues are filled
  function automatic int read_limit(int host);
    return (fill_on && host == FullHost) ? ReadyFill : Cfg.RdCtxHostCap;
  endfunction

  function automatic int write_limit(int host);
    return (fill_on && host == FullHost) ? CplFill : Cfg.WrCtxHostCap;
  endfunction

  // Issue a read context like the scheduler would
  task automatic drive_rd_issue();
    int ctx;
    hf_rd_meta_t meta;
    int unsigned pick;
    rd_issue_valid = 1'b0;
    if (!force_issue && (!traffic_on || !rng_chance(rng, 55))) return;
    ctx = int'(rng_below(rng, NumSlots));
    if (rctx[ctx].st != CtxFree) return;
    meta      = '0;
    pick      = force_issue ? 0 : rng_below(rng, 100);
    meta.kind = pick < 78 ? HF_KIND_HOST : pick < 92 ? HF_KIND_RMW : HF_KIND_SCRUB;
    meta.host = HF_HOST_W'(rng_below(rng, NumHosts));
    // Favour the stalled host so that it reaches its context cap while corrected lines hold slots
    if (stall_host && rng_chance(rng, 30)) meta.host = HF_HOST_W'(StalledHost);
    if (fill_on && rng_chance(rng, 50)) meta.host = HF_HOST_W'(FullHost);
    if (meta.kind == HF_KIND_HOST && host_reads[meta.host] >= read_limit(int'(meta.host))) return;
    meta.tag    = next_tag;
    meta.gen    = HF_GEN_W'(rng_below(rng, 32));
    meta.entry  = next_entry;
    meta.wctx   = HF_WCTX_W'(rng_below(rng, NumWctx));
    meta.poison = rng_chance(rng, 10);
    meta.layout = pick_layout();
    meta.line   = 32'(rng_next(rng));
    next_tag++;
    next_entry++;
    rctx[ctx].st          = CtxIssued;
    rctx[ctx].meta        = meta;
    rctx[ctx].issue_cycle = cycle;
    if (meta.kind == HF_KIND_HOST) host_reads[meta.host]++;
    rd_issue_valid = 1'b1;
    rd_issue_ctx   = HF_RCTX_W'(ctx);
    rd_issue_meta  = meta;
  endtask

  function automatic bit is_host_write(hf_kind_e kind);
    return kind inside {HF_KIND_HOST, HF_KIND_RMW};
  endfunction

  task automatic drive_wr_issue();
    int ctx;
    hf_wr_meta_t meta;
    int unsigned pick;
    wr_issue_valid = 1'b0;
    if (!traffic_on || !rng_chance(rng, 35)) return;
    ctx = int'(rng_below(rng, NumWctx));
    if (wctx[ctx].st != CtxFree) return;
    pick = rng_below(rng, 100);
    meta.kind = pick < 75 ? HF_KIND_HOST : pick < 85 ? HF_KIND_RMW :
                pick < 93 ? HF_KIND_SCRUB : HF_KIND_SPARE;
    meta.host = HF_HOST_W'(rng_below(rng, NumHosts));
    if (fill_on && rng_chance(rng, 50)) meta.host = HF_HOST_W'(FullHost);
    // The scheduler holds a host to the writes it is owed, which bounds its completion queue
    if (is_host_write(meta.kind) && host_owed[meta.host] >= write_limit(int'(meta.host))) return;
    // The scheduler holds background sequences to the reserve
    if (!is_host_write(meta.kind) && bg_writes >= int'(Cfg.WrCtxRsv)) return;
    meta.tag   = next_tag;
    meta.gen   = HF_GEN_W'(rng_below(rng, 32));
    meta.entry = next_entry;
    next_tag++;
    next_entry++;
    wctx[ctx].st          = CtxIssued;
    wctx[ctx].meta        = meta;
    wctx[ctx].issue_cycle = cycle;
    wctx[ctx].line_addr   = HF_SUB_LINE_W'(rng_next(rng));
    wctx[ctx].skip_plan   = meta.kind == HF_KIND_SCRUB && rng_chance(rng, 40);
    wctx[ctx].locked      = 1'b0;
    if (is_host_write(meta.kind)) begin
      host_writes[meta.host]++;
      host_owed[meta.host]++;
    end else begin
      bg_writes++;
    end
    wr_issue_line  = wctx[ctx].line_addr;
    wr_issue_valid = 1'b1;
    wr_issue_ctx   = HF_WCTX_W'(ctx);
    wr_issue_meta  = meta;
  endtask

  // Return read data in random order
  task automatic drive_r();
    int ctx;
    int unsigned pick;
    line_class_e kind;
    expect_t item;
    if (r_held) return;
    r_valid = 1'b0;
    r       = '0;
    if (!rng_chance(rng, 70)) return;
    ctx = -1;
    for (int tries = 0; tries < 8 && ctx < 0; tries++) begin
      int cand;
      cand = int'(rng_below(rng, NumSlots));
      if (rctx[cand].st == CtxIssued && rctx[cand].issue_cycle < cycle) ctx = cand;
    end
    if (ctx < 0) return;
    pick = rng_below(rng, 100);
    kind = pick < 50 ? LineClean : pick < 65 ? LinePoison : pick < 85 ? LineCorrupt : LineAxiErr;
    rctx[ctx].line = build_line(rng, rctx[ctx].meta.layout, kind);
    rctx[ctx].st = CtxReturned;
    rctx[ctx].ret_cycle = cycle;
    lines_by_state[rctx[ctx].line.state]++;
    r_valid = 1'b1;
    r.id = HF_AXI_ID_W'(ctx);
    r.data = rctx[ctx].line.wire_data;
    r.user = rctx[ctx].line.wire_user;
    r.resp = rctx[ctx].line.resp;
    r.last = 1'b1;
    r_pending = '{
        ctx: ctx,
        rd_meta: rctx[ctx].meta,
        wr_meta: '0,
        line: rctx[ctx].line,
        err: 1'b0,
        freed: 1'b0,
        retired: 1'b0
    };
  endtask

  // Book an R beat in the cycle the buffer takes it
  task automatic take_r();
    expect_t item;
    int ctx;
    r_held = r_valid && !r_ready;
    if (r_held) r_stall_cycles++;
    if (!r_valid || !r_ready) return;
    item = r_pending;
    ctx  = item.ctx;
    exp_runmatch.push_back('{ctx: ctx, due: cycle + 3});
    item.retired = 1'b0;
    if (rctx[ctx].meta.kind == HF_KIND_HOST) begin
      exp_read[rctx[ctx].meta.host].push_back(item);
      avail[rctx[ctx].meta.host]++;
    end else begin
      exp_merge.push_back(item);
    end
  endtask

  task automatic drive_b();
    int ctx;
    line_t empty_line;
    empty_line = '{
        wire_data: '0,
        wire_user: '0,
        resp: '0,
        state: HF_LINE_CLEAN,
        data: '0,
        failed_only: 1'b0
    };
    b_valid = 1'b0;
    b = '0;
    if (!rng_chance(rng, 50)) return;
    ctx = -1;
    for (int tries = 0; tries < 8 && ctx < 0; tries++) begin
      int cand;
      cand = int'(rng_below(rng, NumWctx));
      if (wctx[cand].st == CtxIssued && wctx[cand].issue_cycle < cycle && !wctx[cand].skip_plan) begin
        ctx = cand;
      end
    end
    if (ctx < 0) return;
    wctx[ctx].st        = CtxReturned;
    wctx[ctx].ret_cycle = cycle;
    wctx[ctx].err       = rng_chance(rng, 12);
    b_valid             = 1'b1;
    b.id                = HF_AXI_ID_W'(ctx);
    b.resp              = wctx[ctx].err ? HF_AXI_SLVERR : HF_AXI_OKAY;

    // A sparing line keeps its lock until the unlock, every background B completes
    if (wctx[ctx].meta.kind == HF_KIND_SPARE) begin
      wctx[ctx].locked     = 1'b1;
      wctx[ctx].unlock_due = cycle + 2 + int'(rng_below(rng, 40));
      exp_held.push_back('{ctx: ctx, due: cycle + 1});
    end else begin
      exp_wunmatch.push_back('{ctx: ctx, due: cycle + 1});
    end
    if (!is_host_write(wctx[ctx].meta.kind)) begin
      exp_bg_done.push_back('{due: cycle + 2,
                            done: '{
                                kind: wctx[ctx].meta.kind,
                                line: wctx[ctx].line_addr,
                                wctx: HF_WCTX_W'(ctx),
                                written: 1'b1,
                                err: wctx[ctx].err
                            }
                            });
    end
    if (is_host_write(wctx[ctx].meta.kind)) begin
      exp_cpl[wctx[ctx].meta.host].push_back('{ctx: ctx, rd_meta: '0, wr_meta: wctx[ctx].meta,
                                             line: empty_line, err: wctx[ctx].err, freed: 1'b0,
                                             retired: 1'b0});
      avail[wctx[ctx].meta.host]++;
      if (wctx[ctx].err) exp_wr_err.push_back(int'(wctx[ctx].meta.host));
    end
  endtask

  // Act as the merge unit for scrub lines that need no write-back, holding each until taken
  task automatic drive_skip();
    int ctx;
    if (skip_taken) skip_valid = 1'b0;
    skip_taken = 1'b0;
    if (skip_valid) return;
    ctx = -1;
    for (int tries = 0; tries < 8 && ctx < 0; tries++) begin
      int cand;
      cand = int'(rng_below(rng, NumWctx));
      if (wctx[cand].st == CtxIssued && wctx[cand].skip_plan && wctx[cand].issue_cycle < cycle) begin
        ctx = cand;
      end
    end
    if (ctx < 0 || !rng_chance(rng, 50)) return;
    skip_valid = 1'b1;
    skip = '{
        kind: HF_KIND_SCRUB,
        line: wctx[ctx].line_addr,
        wctx: HF_WCTX_W'(ctx),
        written: 1'b0,
        err: 1'b0
    };
  endtask

  // Act as the sparing engine, releasing locked lines after a while
  task automatic drive_unlock();
    bg_unlock_valid = 1'b0;
    bg_unlock_wctx  = '0;
    for (int ctx = 0; ctx < NumWctx; ctx++) begin
      if (!bg_unlock_valid && wctx[ctx].locked && wctx[ctx].unlock_due <= cycle && rng_chance(
              rng, 50
          )) begin
        bg_unlock_valid  = 1'b1;
        bg_unlock_wctx   = HF_WCTX_W'(ctx);
        wctx[ctx].locked = 1'b0;
        exp_bg_unmatch.push_back('{ctx: ctx, due: cycle + 1});
        bg_unlocks++;
      end
    end
  endtask

  // Hand removed queue heads of two retiring hosts to the buffer
  task automatic drive_disc();
    int host;
    disc_valid = 1'b0;
    disc = '0;
    for (int h = 0; h < NumHosts; h++) host_retire[h] = exp_disc[h].size() != 0;
    host_retire[DiscHostA] = host_retire[DiscHostA] || disc_on;
    host_retire[DiscHostB] = host_retire[DiscHostB] || disc_on;

    // Mark reads that may have passed the corrector's input while their host retired
    for (int h = 0; h < NumHosts; h++) begin
      if (host_retire[h]) begin
        foreach (exp_read[h][i]) exp_read[h][i].retired = 1'b1;
      end
    end
    if (!disc_on || !rng_chance(rng, 30)) return;
    host = rng_chance(rng, 50) ? DiscHostA : DiscHostB;
    if (!disc_ready[host]) begin
      disc_full_seen++;
      return;
    end
    disc.opcode = hf_opcode_e'(rng_below(rng, 3));
    disc.host   = HF_HOST_W'(host);
    disc.tag    = next_tag;
    disc.gen    = HF_GEN_W'(rng_below(rng, 32));
    disc.entry  = next_entry;
    disc.line   = 32'(rng_next(rng));
    disc.poison = rng_chance(rng, 10);
    next_tag++;
    next_entry++;
    disc_valid = 1'b1;
    exp_disc[host].push_back('{desc: disc, push_cycle: cycle});
    exp_drop.push_back('{ctx: -1, due: cycle + 1});
    drop_desc.push_back(disc);
    avail[host]++;
    discs_sent++;
  endtask

  // Act as the switch: grant one requesting host
  task automatic drive_grant();
    int hosts[$];
    int host;
    sw_gnt_valid = 1'b0;
    sw_gnt_host  = '0;
    for (int h = 0; h < NumHosts; h++) begin
      if (sw_req[h]) begin
        hosts.push_back(h);
        check(avail[h] > 0, $sformatf("sw_req for host %0d with nothing to send", h));
      end
    end
    if (hosts.size() == 0 || !rng_chance(rng, grant_percent)) return;
    host = hosts[rng_below(rng, hosts.size())];
    if (host == StalledHost && stall_host) return;
    if (host == FullHost && fill_on) return;
    sw_gnt_valid = 1'b1;
    sw_gnt_host  = HF_HOST_W'(host);
    avail[host]--;
  endtask

  // A removed head queued before the grant goes out first. Heads already
  // granted and not yet answered are skipped.
  function automatic bit disc_due(int host);
    int next;
    next = disc_granted[host];
    return exp_disc[host].size() > next && exp_disc[host][next].push_cycle < cycle;
  endfunction

  // Check everything the buffer shows in this cycle
  task automatic observe();
    int grant_now;

    // Unmatch and done of reads
    if (exp_runmatch.size() > 0 && exp_runmatch[0].due < cycle) begin
      fail($sformatf("rctx_unmatch for %0d missing", exp_runmatch[0].ctx));
      void'(exp_runmatch.pop_front());
    end
    if (rctx_unmatch_valid) begin
      if (exp_runmatch.size() == 0) begin
        fail("unexpected rctx_unmatch");
      end else begin
        event_t ev;
        int ctx;
        ev  = exp_runmatch.pop_front();
        ctx = ev.ctx;
        check(int'(rctx_unmatch_id) == ctx && ev.due == cycle, $sformatf(
              "rctx_unmatch id %0d, expected %0d", rctx_unmatch_id, ctx));
        rctx[ctx].st = CtxUnmatched;
        check(done_valid[0] == (rctx[ctx].meta.kind == HF_KIND_HOST), "done[0] valid");
        if (done_valid[0]) begin
          check(done_entry[0] == rctx[ctx].meta.entry && done_host[0] == rctx[ctx].meta.host,
                "done[0] entry or host");
        end
      end
    end else begin
      check(!done_valid[0], "done[0] without unmatch");
    end

    // Unmatch and done of writes
    b_host_ctx = -1;
    if (exp_wunmatch.size() > 0 && exp_wunmatch[0].due < cycle) begin
      fail($sformatf("wctx_unmatch for %0d missing", exp_wunmatch[0].ctx));
      void'(exp_wunmatch.pop_front());
    end
    if (wctx_unmatch_valid) begin
      if (exp_wunmatch.size() == 0) begin
        fail("unexpected wctx_unmatch");
      end else begin
        event_t ev;
        int ctx;
        ev  = exp_wunmatch.pop_front();
        ctx = ev.ctx;
        check(int'(wctx_unmatch_id) == ctx && ev.due == cycle, $sformatf(
              "wctx_unmatch id %0d, expected %0d", wctx_unmatch_id, ctx));
        wctx[ctx].st = CtxUnmatched;
        check(wctx[ctx].meta.kind != HF_KIND_SPARE, "sparing line unlocked at its B");
        check(done_valid[1] == is_host_write(wctx[ctx].meta.kind), "done[1] valid");
        if (done_valid[1]) begin
          check(done_entry[1] == wctx[ctx].meta.entry && done_host[1] == wctx[ctx].meta.host,
                "done[1] entry or host");
        end
        if (is_host_write(wctx[ctx].meta.kind)) b_host_ctx = ctx;
      end
    end else begin
      check(!done_valid[1], "done[1] without unmatch");
    end

    // The B of a sparing line marks its lock as held
    if (exp_held.size() > 0 && exp_held[0].due == cycle) begin
      event_t ev;
      ev = exp_held.pop_front();
      check(wctx_held_valid && int'(wctx_held_id) == ev.ctx, $sformatf(
            "B of sparing line %0d not marked held", ev.ctx));
    end else begin
      check(!wctx_held_valid, "held mark without a sparing B");
    end

    // Lock releases of skipped scrub lines and unlocked sparing lines
    if (skip_valid && skip_ready) begin
      int ctx;
      ctx = int'(skip.wctx);
      check(wctx_bg_unmatch_valid && int'(wctx_bg_unmatch_id) == ctx, $sformatf(
            "skipped scrub line %0d not released", ctx));
      check(exp_bg_unmatch.size() == 0 || exp_bg_unmatch[0].due > cycle,
            "skip taken while an unlock is due");
      wctx[ctx].st = CtxUnmatched;
      exp_bg_done.push_back('{due: cycle + 1, done: skip});
      skip_taken = 1'b1;
      bg_skips++;
    end else if (exp_bg_unmatch.size() > 0 && exp_bg_unmatch[0].due == cycle) begin
      event_t ev;
      ev = exp_bg_unmatch.pop_front();
      check(wctx_bg_unmatch_valid && int'(wctx_bg_unmatch_id) == ev.ctx, $sformatf(
            "unlock of %0d not applied", ev.ctx));
      wctx[ev.ctx].st = CtxUnmatched;
    end else begin
      check(!wctx_bg_unmatch_valid, "lock released with no unlock or skip");
    end

    // Background completions, at most one due in any cycle
    for (int i = exp_bg_done.size() - 1; i >= 0; i--) begin
      if (exp_bg_done[i].due < cycle) begin
        fail($sformatf("background completion of %0d missing", exp_bg_done[i].done.wctx));
        exp_bg_done.delete(i);
      end
    end
    if (bg_done_valid) begin
      int pick;
      pick = -1;
      foreach (exp_bg_done[i]) if (exp_bg_done[i].due == cycle) pick = i;
      if (pick < 0) begin
        fail("unexpected background completion");
      end else begin
        bg_exp_t expected;
        expected = exp_bg_done[pick];
        exp_bg_done.delete(pick);
        check(bg_done == expected.done, $sformatf(
              "background completion of %0d: %p, expected %p",
              expected.done.wctx,
              bg_done,
              expected.done
              ));
        bg_dones++;
      end
    end

    // Entries of removed heads, one cycle after they enter
    if (exp_drop.size() > 0 && exp_drop[0].due < cycle) begin
      fail($sformatf("drop of entry %0d missing", drop_desc[0].entry));
      void'(exp_drop.pop_front());
      void'(drop_desc.pop_front());
    end
    if (exp_drop.size() > 0 && exp_drop[0].due == cycle) begin
      hf_desc_t item;
      void'(exp_drop.pop_front());
      item = drop_desc.pop_front();
      check(drop_valid && drop_entry == item.entry && drop_host == item.host, $sformatf(
            "removed head of entry %0d not dropped", item.entry));
      drops_seen++;
    end else begin
      check(!drop_valid, "drop with no removed head");
    end

    // A completion is reported sent in the cycle before its response
    if (cpl_sent_valid) cpl_sent_count++;

    // Responses two cycles after their grant
    grant_now = gnt_hist[1];
    check(sw_rsp_valid == (grant_now >= 0), "response exactly two cycles after grant");
    if (sw_rsp_valid && grant_now >= 0) begin
      int host;
      host = grant_now;
      check(int'(sw_rsp.host) == host, "response host");
      if (disc_hist[1]) begin
        disc_item_t item;
        item = exp_disc[host].pop_front();
        check(
            sw_rsp.tag == item.desc.tag && sw_rsp.gen == item.desc.gen &&
              sw_rsp.entry == item.desc.entry &&
              sw_rsp.kind == (item.desc.opcode == HF_OP_RD ? HF_RSP_DATA : HF_RSP_CPL),
            $sformatf("host %0d removed head out of order or wrong id", host));
        disc_granted[host]--;
        discs_back++;
      end else if (sw_rsp.kind == HF_RSP_DATA) begin
        if (exp_read[host].size() == 0) begin
          fail($sformatf("data response for host %0d with no read", host));
        end else begin
          expect_t item;
          int ctx;
          item = exp_read[host].pop_front();
          ctx  = item.ctx;
          check(last_rfree == ctx, $sformatf("read %0d not freed with its response", ctx));
          check(
              sw_rsp.tag == item.rd_meta.tag && sw_rsp.gen == item.rd_meta.gen &&
                sw_rsp.entry == item.rd_meta.entry,
              $sformatf("host %0d read out of order or wrong id (ctx %0d)", host, ctx));
          check(sw_rsp.status == HF_ST_OK, "read status");
          // A retiring host's plain read skips the corrector, and its port drops the response
          if (item.retired && item.line.state == HF_LINE_CORRECTED && sw_rsp.poison) begin
            retired_skips++;
          end else begin
            check(sw_rsp.poison == (item.line.state inside {HF_LINE_POISON, HF_LINE_UNCORR}),
                  $sformatf("poison of ctx %0d state %0d", ctx, item.line.state));
          end
          if (item.line.state != HF_LINE_UNCORR &&
              !(item.retired && item.line.state == HF_LINE_CORRECTED && sw_rsp.poison)) begin
            check(sw_rsp.data == item.line.data, $sformatf("data of ctx %0d", ctx));
          end
          responses++;
        end
      end else begin
        if (exp_cpl[host].size() == 0) begin
          fail($sformatf("completion for host %0d with none queued", host));
        end else begin
          expect_t item;
          int ctx;
          item = exp_cpl[host].pop_front();
          ctx  = item.ctx;
          check(cpl_sent_prev == host, $sformatf(
                "completion of write %0d to host %0d not reported sent", ctx, host));
          host_owed[host]--;
          check(
              sw_rsp.tag == item.wr_meta.tag && sw_rsp.gen == item.wr_meta.gen &&
                sw_rsp.entry == item.wr_meta.entry,
              $sformatf("host %0d completion out of order (ctx %0d)", host, ctx));
          check(sw_rsp.status == (item.err ? HF_ST_MEM_ERR : HF_ST_OK), "completion status");
          check(!sw_rsp.poison && sw_rsp.data == '0, "completion carries no data");
          responses++;
        end
      end
    end

    if (!(sw_rsp_valid && grant_now >= 0 && !disc_hist[1] && sw_rsp.kind == HF_RSP_CPL)) begin
      check(cpl_sent_prev < 0, "completion reported sent without its response");
    end
    cpl_sent_prev = cpl_sent_valid ? int'(cpl_sent_host) : -1;

    // Frees
    last_rfree = -1;
    if (rctx_free_valid) begin
      int ctx;
      ctx = int'(rctx_free_id);
      check(rctx[ctx].st == CtxUnmatched, $sformatf("rctx_free of %0d before its data", ctx));
      rctx[ctx].st = CtxFree;
      rctx[ctx].free_cycle = cycle;
      if (rctx[ctx].meta.kind == HF_KIND_HOST) begin
        host_reads[rctx[ctx].meta.host]--;
        check(gnt_hist[0] == int'(rctx[ctx].meta.host), "host read freed without a grant");
      end else begin
        int first;
        first = -1;
        foreach (exp_merge[i]) if (first < 0 && !exp_merge[i].freed) first = i;
        check(first >= 0 && exp_merge[first].ctx == ctx, $sformatf(
              "merge slot %0d read out of R order", ctx));
        if (first >= 0) exp_merge[first].freed = 1'b1;
      end
      last_rfree = ctx;
    end
    // A host write frees its context at its B, ahead of any background free
    if (b_host_ctx >= 0) begin
      check(wctx_free_valid && int'(wctx_free_id) == b_host_ctx, $sformatf(
            "write %0d not freed at its B", b_host_ctx));
    end
    if (wctx_free_valid) begin
      int ctx;
      ctx = int'(wctx_free_id);
      check(wctx[ctx].st == CtxUnmatched, $sformatf("wctx_free of %0d before its B", ctx));
      wctx[ctx].st = CtxFree;
      if (!is_host_write(wctx[ctx].meta.kind)) bg_writes--;
      if (is_host_write(wctx[ctx].meta.kind)) begin
        host_writes[wctx[ctx].meta.host]--;
        check(ctx == b_host_ctx, $sformatf("write %0d freed after its B", ctx));
      end
    end

    // Merge items in R order
    if (rmw_valid && rmw_ready) begin
      if (exp_merge.size() == 0) begin
        fail("unexpected merge item");
      end else begin
        expect_t item;
        int ctx;
        item = exp_merge.pop_front();
        ctx  = item.ctx;
        check(item.freed, $sformatf("merge slot %0d not freed when read", ctx));
        check(rmw_item.meta == item.rd_meta, $sformatf("merge meta of ctx %0d", ctx));
        check(rmw_item.state == item.line.state, $sformatf("merge state of ctx %0d", ctx));
        if (item.line.state != HF_LINE_UNCORR) begin
          check(rmw_item.data == item.line.data, $sformatf("merge data of ctx %0d", ctx));
        end
        check(rmw_failed_only == item.line.failed_only, $sformatf(
              "merge failed-group flag of ctx %0d", ctx));
        if (rmw_failed_only) failed_only_merges++;
        merges++;
      end
    end

    check(b_ready, "B always ready");

    // One write error report per failed host write, in B order
    if (wr_err_valid) begin
      if (exp_wr_err.size() == 0) begin
        fail("write error report with no failed write");
      end else begin
        check(int'(wr_err_host) == exp_wr_err.pop_front(), "write error host");
        wr_errs++;
      end
    end

    // One record per corrected line or AXI read error
    if (rec_valid) begin
      int changed;
      changed = 0;
      for (int d = 0; d < HF_DEVICES; d++) changed += int'(rec.dev_count[d]);
      check(rec.uncorr == rec.axi_err, "only AXI errors are uncorrectable here");
      check(rec.uncorr ? changed == 0 : changed > 0 && changed <= 12, $sformatf(
            "record counts %0d symbols", changed));
      records++;
    end

    // Advance the grant history
    gnt_hist[1]  = gnt_hist[0];
    gnt_hist[0]  = sw_gnt_valid ? int'(sw_gnt_host) : -1;
    disc_hist[1] = disc_hist[0];
    disc_hist[0] = sw_gnt_valid && disc_due(int'(sw_gnt_host));
    if (disc_hist[0]) disc_granted[sw_gnt_host]++;
  endtask

  function automatic int busy_contexts();
    int count;
    count = 0;
    for (int i = 0; i < NumSlots; i++) if (rctx[i].st != CtxFree) count++;
    for (int i = 0; i < NumWctx; i++) if (wctx[i].st != CtxFree) count++;
    return count;
  endfunction

  task automatic idle_inputs();
    r_valid         = 1'b0;
    r               = '0;
    b_valid         = 1'b0;
    b               = '0;
    rd_issue_valid  = 1'b0;
    rd_issue_ctx    = '0;
    rd_issue_meta   = '0;
    wr_issue_valid  = 1'b0;
    wr_issue_ctx    = '0;
    wr_issue_meta   = '0;
    sw_gnt_valid    = 1'b0;
    sw_gnt_host     = '0;
    rmw_ready       = 1'b0;
    wr_issue_line   = '0;
    skip_valid      = 1'b0;
    skip_taken      = 1'b0;
    skip            = '0;
    bg_unlock_valid = 1'b0;
    bg_unlock_wctx  = '0;
    disc_valid      = 1'b0;
    disc            = '0;
    host_retire     = '0;
  endtask

  // One cycle of stimulus and checks
  task automatic step_body();
    drive_rd_issue();
    drive_wr_issue();
    drive_r();
    drive_b();
    drive_skip();
    drive_unlock();
    drive_disc();
    drive_grant();
    rmw_ready = rng_chance(rng, 60);
    #1;
    take_r();
    observe();
    cycle++;
  endtask

  task automatic step();
    @(negedge clk);
    step_body();
  endtask

  initial begin
    logic [HF_DATA_W-1:0] ramp;
    rst_ni         = 1'b0;
    rng.state      = 64'h5eed_0f4d_b0f0_0001;
    passed         = 0;
    failed         = 0;
    cycle          = 0;
    responses      = 0;
    merges         = 0;
    next_tag       = '0;
    next_entry     = '0;
    force_issue    = 1'b0;
    grant_percent  = 80;
    stall_host     = 1'b0;
    ready_peak     = 0;
    disc_valid     = 1'b0;
    disc           = '0;
    host_retire    = '0;
    disc_on        = 1'b0;
    discs_sent     = 0;
    discs_back     = 0;
    disc_full_seen = 0;
    drops_seen     = 0;
    cpl_sent_count = 0;
    fill_on        = 1'b0;
    for (int i = 0; i < 4; i++) lines_by_state[i] = 0;
    records            = 0;
    wr_errs            = 0;
    retired_skips      = 0;
    bg_dones           = 0;
    bg_skips           = 0;
    bg_unlocks         = 0;
    failed_only_merges = 0;
    r_stall_cycles     = 0;
    model_reset();
    idle_inputs();

    // Check the testbench encoder against an independent codeword
    for (int i = 0; i < 64; i++) ramp[8*i+:8] = 8'(i);
    check(rs_encode(ramp) == 128'h588c6104dcef0ba3c9ae912f99086002, "testbench RS encoder");

    repeat (3) @(negedge clk);
    rst_ni = 1'b1;
    $display("tb_hf_rdbuf: random traffic");
    traffic_on = 1'b1;

    for (int i = 0; i < RunCycles; i++) begin
      if (i == ResetAt) begin
        $display("tb_hf_rdbuf: host %0d peaked at %0d queued reads, holds %0d read contexts",
                 StalledHost, ready_peak, host_reads[StalledHost]);
        check(ready_peak >= Cfg.RdCtxHostCap - 2, "stalled host filled its ready list");
        // Reset in mid-traffic, then start again at once
        $display("tb_hf_rdbuf: reset with %0d contexts busy at cycle %0d", busy_contexts(), cycle);
        @(negedge clk);
        idle_inputs();
        rst_ni = 1'b0;
        repeat (3) @(negedge clk);
        model_reset();
        rst_ni      = 1'b1;
        force_issue = 1'b1;
        step_body();
        force_issue = 1'b0;
        check(rd_issue_valid, "issue in the first cycle after reset");
      end
      // Slow the hosts down and stall one of them for a while
      if (i == SlowFrom) begin
        $display("tb_hf_rdbuf: slow switch, host %0d takes no responses", StalledHost);
        grant_percent = 25;
        stall_host = 1'b1;
      end
      if (i == SlowTo) begin
        grant_percent = 80;
        stall_host = 1'b0;
      end
      // Two hosts retire and their removed heads mix with their responses
      if (i == DiscFrom) begin
        $display("tb_hf_rdbuf: hosts %0d and %0d retire at cycle %0d", DiscHostA, DiscHostB, cycle);
        disc_on = 1'b1;
      end
      if (i == DiscTo) disc_on = 1'b0;
      step();
      if (exp_read[StalledHost].size() > ready_peak) ready_peak = exp_read[StalledHost].size();
      if (i % 2000 == 0) begin
        $display("tb_hf_rdbuf: cycle %0d, %0d responses, %0d merges, %0d checks passed", cycle,
                 responses, merges, passed);
      end
    end

    // Fill the ready list and the completion queue of one host to their depth
    $display(
        "tb_hf_rdbuf: host %0d takes no responses until it holds %0d reads and %0d completions",
        FullHost, ReadyFill, CplFill);
    fill_on = 1'b1;
    for (int i = 0; i < FillLimit; i++) begin
      if (exp_read[FullHost].size() == ReadyFill && exp_cpl[FullHost].size() == CplFill) break;
      step();
    end
    repeat (50) step();
    $display("tb_hf_rdbuf: host %0d waits with %0d reads and %0d completions at cycle %0d",
             FullHost, exp_read[FullHost].size(), exp_cpl[FullHost].size(), cycle);
    check(exp_read[FullHost].size() == ReadyFill && exp_cpl[FullHost].size() == CplFill, $sformatf(
          "host %0d reached %0d reads and %0d completions",
          FullHost,
          exp_read[FullHost].size(),
          exp_cpl[FullHost].size()
          ));
    check(
        int'(dut.u_release.ready_count[FullHost]) == ReadyFill &&
          int'(dut.u_release.cpl_count[FullHost]) == CplFill,
        $sformatf(
        "ready list holds %0d and completion queue %0d",
        dut.u_release.ready_count[FullHost],
        dut.u_release.cpl_count[FullHost]
        ));
    fill_on = 1'b0;

    // Drain every context
    $display("tb_hf_rdbuf: draining %0d busy contexts", busy_contexts());
    traffic_on = 1'b0;
    for (int i = 0; i < DrainLimit && busy_contexts() > 0; i++) step();
    repeat (10) step();
    check(busy_contexts() == 0, $sformatf("%0d contexts never retired", busy_contexts()));
    for (int h = 0; h < NumHosts; h++) begin
      check(exp_read[h].size() == 0 && exp_cpl[h].size() == 0 && avail[h] == 0, $sformatf(
            "host %0d still has responses queued", h));
      check(host_writes[h] == 0 && host_owed[h] == 0, $sformatf(
            "host %0d still holds %0d write contexts and is owed %0d completions",
            h,
            host_writes[h],
            host_owed[h]
            ));
    end
    check(exp_merge.size() == 0, "merge items left");
    for (int h = 0; h < NumHosts; h++) check(exp_disc[h].size() == 0, "removed heads left");
    $display("tb_hf_rdbuf: %0d removed heads sent, %0d returned, queue full %0d times", discs_sent,
             discs_back, disc_full_seen);
    check(discs_sent > 300 && discs_back == discs_sent && disc_full_seen > 10,
          "removed heads too few or lost");
    check(drops_seen == discs_sent && exp_drop.size() == 0, $sformatf(
          "%0d of %0d removed heads dropped", drops_seen, discs_sent));
    $display("tb_hf_rdbuf: %0d completions reported sent", cpl_sent_count);
    check(
        lines_by_state[HF_LINE_CLEAN] > 100 && lines_by_state[HF_LINE_POISON] > 50 &&
          lines_by_state[HF_LINE_CORRECTED] > 100 && lines_by_state[HF_LINE_UNCORR] > 100,
        "line mix covered");
    check(records > 200, $sformatf("%0d line records", records));
    check(exp_wr_err.size() == 0 && wr_errs > 50, $sformatf("%0d write error reports", wr_errs));
    check(exp_bg_done.size() == 0 && exp_bg_unmatch.size() == 0, "background events left");
    check(bg_dones > 100 && bg_skips > 20 && bg_unlocks > 50, $sformatf(
          "%0d background completions, %0d skipped, %0d unlocked", bg_dones, bg_skips, bg_unlocks));
    check(failed_only_merges > 0, "no merge item with corrections on the failed group only");
    $display("tb_hf_rdbuf: %0d background completions, %0d skipped write-backs, %0d unlocks",
             bg_dones, bg_skips, bg_unlocks);
    $display("tb_hf_rdbuf: %0d merge items corrected on the failed group only", failed_only_merges);

    $display("tb_hf_rdbuf: lines clean %0d poison %0d corrected %0d uncorrectable %0d",
             lines_by_state[HF_LINE_CLEAN], lines_by_state[HF_LINE_POISON],
             lines_by_state[HF_LINE_CORRECTED], lines_by_state[HF_LINE_UNCORR]);
    $display("tb_hf_rdbuf: %0d responses, %0d merges, %0d records, R held %0d cycles", responses,
             merges, records, r_stall_cycles);
    $display("tb_hf_rdbuf: %0d reads of retiring hosts skipped the corrector", retired_skips);
    $display("tb_hf_rdbuf: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_hf_rdbuf failed");
    $finish;
  end

  // Stop a hung run
  initial begin
    #2ms;
    $display("tb_hf_rdbuf: 0 passed, 1 failed (watchdog)");
    $fatal(1, "tb_hf_rdbuf timed out");
  end

endmodule
