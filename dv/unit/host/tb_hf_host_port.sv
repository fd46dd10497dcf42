// Host port unit test

module tb_hf_host_port;
  import hf_pkg::*;

  localparam hf_cfg_t Cfg = HF_CFG_DEFAULT;
  localparam int unsigned Depth = Cfg.IngressDepth;
  localparam int unsigned CreditMax = Cfg.RspCreditMax;
  localparam int unsigned RandomCycles = 40000;
  localparam int unsigned WindowCycles = 1000;
  localparam int unsigned WindowsPerRound = RandomCycles / 2 / WindowCycles;
  localparam int unsigned FreeWindows = WindowsPerRound * 2 / 5;
  localparam int unsigned CycleLimit = 200000;
  localparam int TicksCap = 65280;
  // Response delay that keeps a stale answer back until the test lets it go
  localparam int StaleHold = 1 << 30;

  // Backend plans for a request that leaves the ingress queue
  typedef enum int {
    PLAN_ALLOC,
    PLAN_ERR,
    PLAN_LATE_RSP,
    PLAN_LATE_BIND,
    PLAN_NOTHING,
    PLAN_STALE_BIND,
    PLAN_STALE_ERR
  } plan_e;

  // Stimulus modes of one random traffic window
  typedef enum int {
    MODE_FREE,
    MODE_WITHHOLD,
    MODE_PIPE_HOLD,
    MODE_TRICKLE
  } mode_e;

  typedef struct {
    mode_e mode;
    int    span;
  } window_t;

  typedef enum int {
    FATAL_NO_CREDIT,
    FATAL_OPCODE,
    FATAL_WR_MASK,
    FATAL_PTL_MASK,
    FATAL_TAG_BUSY,
    FATAL_RSP_CREDIT
  } fatal_e;

  typedef struct {
    logic [HF_TAG_W-1:0] tag;
    hf_opcode_e          opcode;
    logic [HF_GEN_W-1:0] gen;
    hf_host_req_t        req;
    int                  accept_cycle;
    int                  bind_cycle;
    bit                  done;
    bit                  err_sent;
    hf_status_e          err_status;
    hf_status_e          rsp_status;
  } inst_t;

  typedef struct {
    int                    due;
    int                    inst;
    bit                    is_bind;
    logic [HF_ENTRY_W-1:0] entry;
    logic [HF_GEN_W-1:0]   gen;
    hf_status_e            status;
    int                    rsp_delay;
  } action_t;

  typedef struct {
    int          arrival;
    int          inst;
    hf_int_rsp_t rsp;
  } sw_item_t;

  typedef struct {
    int                    due;
    logic [HF_ENTRY_W-1:0] entry;
  } back_t;

  logic clk;
  logic rst_n;

  logic req_valid;
  hf_host_req_t req;
  logic req_credit;
  logic rsp_valid;
  hf_host_rsp_t rsp;
  logic rsp_credit;
  logic fatal;
  logic port_rst_done;
  logic port_rst;
  logic rst_req;
  logic rst_drain;
  logic rst_active;
  logic retire;
  logic drain_mode;
  logic pipe_idle;
  logic enable;
  logic [HF_TIMEOUT_W-1:0] prescale;
  logic [HF_TIMEOUT_W-1:0] ticks;
  logic pipe_valid;
  hf_pipe_t pipe;
  logic pipe_ready;
  logic [HF_TAG_W-1:0] chk_tag;
  logic [HF_GEN_W-1:0] chk_gen;
  logic chk_busy;
  logic bind_valid;
  logic [HF_TAG_W-1:0] bind_tag;
  logic [HF_GEN_W-1:0] bind_gen;
  logic [HF_ENTRY_W-1:0] bind_entry;
  logic err_valid;
  hf_err_rsp_t err;
  logic err_ready;
  logic sw_open;
  logic sw_match;
  logic sw_rsp_valid;
  hf_int_rsp_t sw_rsp;
  logic rsp_back;

  int passed;
  int failed;
  int cycle;
  logic [63:0] rng;

  // Testbench model state
  inst_t insts[$];
  int outstanding[HF_TAGS];
  logic [HF_GEN_W-1:0] model_gen[HF_TAGS];
  int accepted[$];
  action_t actions[$];
  action_t err_pending[$];
  sw_item_t sw_ready[$];
  sw_item_t sw_flight[$];
  back_t backs[$];
  logic [HF_ENTRY_W-1:0] free_pool[$];
  int host_credits;
  int port_credits;
  int last_arrival;
  int last_sw_inst;
  hf_int_rsp_t last_sw_rsp;
  bit last_sw_valid;
  int due_sw_inst;
  hf_int_rsp_t due_sw_rsp;
  bit due_sw_valid;
  bit withhold;
  bit pipe_hold;
  bit sending;
  bit expect_fatal;
  int tag_span;
  int force_fresh;
  int force_stale;
  int force_tag;
  int force_opcode;
  int force_bind_delay;
  int force_fresh_delay;
  int force_stale_delay;
  bit err_taken;
  bit fatal_grace;
  int fatal_cycle;
  int fatal_from;
  bit fatal_probed[HF_TAGS];
  int n_fatal_timeouts;
  bit trickle;
  int n_fatal_backs;

  // Port reset plan and model
  bit port_rst_seen;
  bit rst_seen;
  bit rst_in_plan;
  bit rst_req_plan;
  bit rst_drain_plan;
  bit in_reset;
  bit drain_latched;
  bit done_model;
  bit junk_in_reset;
  int rst_cycle;
  int release_cycle;
  int retired_cycle;
  int leave_cycle;
  int done_cycle;
  int n_resets;
  int n_junk;
  int worst_retire;
  bit leave_credit;

  // Counters for the summary
  int n_accepted;
  int n_responses;
  int n_timeouts;
  int n_errors;
  int n_data;
  int n_discards;
  int n_stale_pops;
  int n_stale_err;
  int n_deadline_probes;
  int n_stage_discards;

  hf_host_port #(
      .Cfg  (Cfg),
      .req_t(hf_host_req_t),
      .rsp_t(hf_host_rsp_t)
  ) u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .req_valid_i       (req_valid),
      .req_i             (req),
      .req_credit_o      (req_credit),
      .rsp_valid_o       (rsp_valid),
      .rsp_o             (rsp),
      .rsp_credit_i      (rsp_credit),
      .fatal_o           (fatal),
      .port_rst_i        (port_rst),
      .port_rst_done_o   (port_rst_done),
      .port_rst_active_o (rst_active),
      .retire_o          (retire),
      .drain_o           (drain_mode),
      .enable_i          (enable),
      .timeout_prescale_i(prescale),
      .timeout_ticks_i   (ticks),
      .port_rst_req_i    (rst_req),
      .port_rst_drain_i  (rst_drain),
      .pipe_valid_o      (pipe_valid),
      .pipe_o            (pipe),
      .pipe_ready_i      (pipe_ready),
      .pipe_idle_i       (pipe_idle),
      .chk_tag_i         (chk_tag),
      .chk_gen_o         (chk_gen),
      .chk_busy_o        (chk_busy),
      .bind_valid_i      (bind_valid),
      .bind_tag_i        (bind_tag),
      .bind_gen_i        (bind_gen),
      .bind_entry_i      (bind_entry),
      .err_valid_i       (err_valid),
      .err_i             (err),
      .err_ready_o       (err_ready),
      .sw_open_o         (sw_open),
      .sw_match_i        (sw_match),
      .sw_rsp_valid_i    (sw_rsp_valid),
      .sw_rsp_i          (sw_rsp),
      .rsp_back_o        (rsp_back)
  );

  // Run a free clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Draw from a fixed-seed xorshift generator
  function automatic logic [31:0] next_rand();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 7);
    rng = rng ^ (rng << 17);
    return rng[31:0];
  endfunction

  function automatic int rand_range(int low, int high);
    return low + int'(next_rand() % (high - low + 1));
  endfunction

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 30) $display("host_port: FAIL at cycle %0d: %s", cycle, what);
    end
  endtask

  // The port takes a limit above TicksCap as TicksCap
  function automatic int due_ticks();
    return int'(ticks) > TicksCap ? TicksCap : int'(ticks);
  endfunction

  function automatic int min_timeout();
    return (due_ticks() - 1) * int'(prescale);
  endfunction

  // The sweep visits every tag once per HF_TAGS cycles, plus two cycles to
  // read the stamp and margin for the edge the request was driven on
  function automatic int max_timeout();
    return due_ticks() * int'(prescale) + HF_TAGS + 4;
  endfunction

  // Forget everything across a reset
  task automatic clear_model();
    insts.delete();
    accepted.delete();
    actions.delete();
    err_pending.delete();
    sw_ready.delete();
    sw_flight.delete();
    backs.delete();
    free_pool.delete();
    for (int e = 0; e < 1024; e++) free_pool.push_back(HF_ENTRY_W'(e));
    for (int t = 0; t < HF_TAGS; t++) begin
      outstanding[t] = -1;
      model_gen[t]   = '0;
    end
    host_credits  = 0;
    port_credits  = 0;
    last_arrival  = 0;
    last_sw_valid = 1'b0;
    due_sw_valid  = 1'b0;
    expect_fatal  = 1'b0;
    rst_in_plan   = 1'b0;
    rst_req_plan  = 1'b0;
    port_rst_seen = 1'b0;
    in_reset      = 1'b0;
    done_model    = 1'b0;
    retired_cycle = -1;
  endtask

  // Forget what a port reset takes away: old requests are never answered,
  // tags step their generation, credits on both sides restart from zero and
  // requests between the permission read and allocation are dropped. A beat
  // of the cycle before t is discarded, because the port checks it in t.
  task automatic start_reset_model();
    if (accepted.size() != 0 && insts[accepted[$]].accept_cycle == cycle - 1) begin
      insts[accepted[$]].done = 1'b1;
      void'(accepted.pop_back());
      n_stage_discards++;
    end
    for (int t = 0; t < HF_TAGS; t++) begin
      if (outstanding[t] >= 0) insts[outstanding[t]].done = 1'b1;
      outstanding[t] = -1;
      model_gen[t]   = model_gen[t] + 1'b1;
    end
    actions.delete();
    host_credits  = 0;
    port_credits  = 0;
    expect_fatal  = 1'b0;
    in_reset      = 1'b1;
    drain_latched = rst_drain;
    rst_cycle     = cycle;
    retired_cycle = -1;
    n_resets++;
  endtask

  // Every response of the port's requests is back and nothing is queued
  function automatic bit model_retired();
    return free_pool.size() == 1024 && sw_ready.size() == 0 && sw_flight.size() == 0 &&
           backs.size() == 0 && accepted.size() == 0 && actions.size() == 0 &&
           err_pending.size() == 0 && !err_valid;
  endfunction

  // Check the containment outputs of the last edge
  task automatic observe_reset();
    if (in_reset && cycle > rst_cycle) begin
      if (cycle == rst_cycle + 1) begin
        check(rst_active, "port reset not active after the request");
        check(!port_rst_done, "done still high at the start of a reset");
        done_model = 1'b0;
      end
      if (retired_cycle < 0 && model_retired()) retired_cycle = cycle;
      if (port_rst_done && !done_model) begin
        check(model_retired(), "done with old work outstanding");
        done_model = 1'b1;
        done_cycle = cycle;
        if (cycle - rst_cycle > worst_retire) worst_retire = cycle - rst_cycle;
      end
      if (retired_cycle >= 0 && !done_model) begin
        check(cycle - retired_cycle < 8, "done late after the last response came back");
      end
      if (!rst_active) begin
        check(done_model, "port left reset before done");
        check(done_model && done_cycle < cycle, "done rose with the first fresh credit");
        check(!rst_in_plan && !rst_req_plan, "port left reset with a request still high");
        in_reset = 1'b0;
        leave_cycle = cycle;
        leave_credit = req_credit;
      end else begin
        check(!req_credit, "request credit during port reset");
        check(!rsp_valid, "response during port reset");
        check(!fatal, "fatal during port reset");
        check(sw_open, "resetting port closed to the switch");
        check(retire, "resetting port not retiring");
        check(drain_mode == drain_latched, "drain mode not held from the request");
      end
    end else if (!in_reset) begin
      check(!rst_active, "port reset active without a request");
      check(!drain_mode, "drain mode outside a reset");
      check(retire == (expect_fatal && cycle >= fatal_from), "retire differs from the fatal state");
      check(port_rst_done == done_model, "done changed outside a reset");
    end
  endtask


  task automatic apply_reset(int enable_delay);
    rst_n = 1'b0;
    req_valid = 1'b0;
    rsp_credit = 1'b0;
    port_rst = 1'b0;
    rst_req = 1'b0;
    bind_valid = 1'b0;
    err_valid = 1'b0;
    err_taken = 1'b0;
    sw_match = 1'b0;
    sw_rsp_valid = 1'b0;
    enable = 1'b0;
    clear_model();
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    release_cycle = cycle;

    // Return a response credit in the first cycle after reset
    rsp_credit = 1'b1;
    port_credits = 1;
    for (int i = 0; i < enable_delay; i++) begin
      @(negedge clk);
      cycle++;
      rsp_credit = 1'b0;
      check(!req_credit, "credit before the pool map is ready");
      check(!fatal, "fatal after reset");
    end
    enable = 1'b1;
  endtask

  // Check a response against the request it answers
  task automatic check_response();
    int id;
    check(!fatal || fatal_grace, "response in the fatal state");
    check(port_credits > 0, "response without a credit");
    port_credits--;
    id = outstanding[rsp.tag];
    check(id >= 0, $sformatf("response for idle tag %0d", rsp.tag));
    if (id < 0) return;
    check(rsp.kind == ((insts[id].opcode == HF_OP_RD) ? HF_RSP_DATA : HF_RSP_CPL), $sformatf(
          "tag %0d: wrong response kind", rsp.tag));
    case (rsp.status)
      HF_ST_OK, HF_ST_MEM_ERR: begin
        check(due_sw_valid && due_sw_inst == id, $sformatf(
              "tag %0d: switch response of another request delivered", rsp.tag));
        check(
            rsp.status == due_sw_rsp.status && rsp.poison == due_sw_rsp.poison &&
              rsp.data == (rsp.kind == HF_RSP_DATA ? due_sw_rsp.data : '0),
            $sformatf("tag %0d: delivered payload differs from the switch response", rsp.tag));
        n_data++;
      end
      HF_ST_TIMEOUT: begin
        check(cycle - insts[id].accept_cycle > min_timeout(), $sformatf(
              "tag %0d: timeout after %0d cycles", rsp.tag, cycle - insts[id].accept_cycle));
        check(rsp.data == '0 && !rsp.poison, "timeout response carries data");
        model_gen[rsp.tag] = model_gen[rsp.tag] + 1'b1;
        n_timeouts++;
      end
      HF_ST_DECODE_ERR, HF_ST_PERM_ERR: begin
        check(insts[id].err_sent && insts[id].err_status == rsp.status, $sformatf(
              "tag %0d: error response never sent", rsp.tag));
        check(rsp.data == '0 && !rsp.poison, "error response carries data");
        n_errors++;
      end
      default: check(1'b0, $sformatf("tag %0d: bad status %0d", rsp.tag, rsp.status));
    endcase
    insts[id].done = 1'b1;
    insts[id].rsp_status = rsp.status;
    outstanding[rsp.tag] = -1;
    n_responses++;
  endtask

  // Watch the outputs of the last edge
  task automatic observe_outputs();
    if (rsp_valid) begin
      check_response();
    end else if (due_sw_valid && !expect_fatal) begin
      // A response for a live, bound request well before its timeout must arrive
      int id;
      id = due_sw_inst;
      if (!insts[id].done && outstanding[insts[id].tag] == id && insts[id].bind_cycle >= 0 &&
          cycle - insts[id].accept_cycle < min_timeout() - 300) begin
        check(1'b0, $sformatf("tag %0d: live switch response dropped", insts[id].tag));
      end
    end
    if (due_sw_valid && !rsp_valid) n_discards++;
    if (backs.size() != 0 && backs[0].due == cycle) begin
      check(rsp_back, "switch response not counted back");
      free_pool.push_back(backs[0].entry);
      if (expect_fatal) n_fatal_backs++;
      void'(backs.pop_front());
    end else begin
      check(!rsp_back, "response counted back without a switch response");
    end
    if (in_reset) begin
      // Checked by observe_reset
    end else if (expect_fatal && cycle >= fatal_from) begin
      check(fatal, "fatal not raised");
      check(!req_credit, "credit in the fatal state");
      check(!rsp_valid || fatal_grace, "response in the fatal state");
      fatal_grace = 1'b0;
    end else if (expect_fatal) begin
      check(!fatal, "fatal raised before the beat was checked");
    end else begin
      check(!fatal, "unexpected fatal");
    end
    observe_reset();
  endtask

  // Plan what the firewall and memory do with a request
  task automatic plan_request(int id, bit stale);
    action_t act;
    plan_e   plan;
    act = '{
        due: 0,
        inst: id,
        is_bind: 1'b1,
        entry: '0,
        gen: insts[id].gen,
        status: HF_ST_OK,
        rsp_delay: 0
    };
    if (stale) begin
      int pick;
      pick = rand_range(0, 9);
      plan = pick < 4 ? PLAN_NOTHING : pick < 7 ? PLAN_STALE_BIND : PLAN_STALE_ERR;
      if (force_stale >= 0) plan = plan_e'(force_stale);
    end else begin
      int pick;
      pick = rand_range(0, 99);
      plan = pick < 55 ? PLAN_ALLOC : pick < 75 ? PLAN_ERR : pick < 85 ? PLAN_LATE_RSP :
             pick < 92 ? PLAN_LATE_BIND : PLAN_NOTHING;
      if (force_fresh >= 0) plan = plan_e'(force_fresh);
    end
    case (plan)
      PLAN_ALLOC, PLAN_STALE_BIND: begin
        act.due = cycle + rand_range(1, 6);
        act.rsp_delay = rand_range(4, 80);
        if (force_bind_delay >= 0) act.due = cycle + force_bind_delay;
        if (stale && force_stale_delay >= 0) act.rsp_delay = force_stale_delay;
        if (!stale && force_fresh_delay >= 0) act.rsp_delay = force_fresh_delay;
        actions.push_back(act);
      end
      PLAN_LATE_RSP: begin
        act.due = cycle + rand_range(1, 6);
        act.rsp_delay = min_timeout() + int'(prescale) + rand_range(0, 400);
        actions.push_back(act);
      end
      PLAN_LATE_BIND: begin
        act.due = cycle + min_timeout() + int'(prescale) + 300;
        act.rsp_delay = rand_range(4, 40);
        actions.push_back(act);
      end
      PLAN_ERR, PLAN_STALE_ERR: begin
        act.is_bind = 1'b0;
        act.due = cycle + rand_range(1, 6);
        act.status = next_rand() % 2 == 0 ? HF_ST_DECODE_ERR : HF_ST_PERM_ERR;
        err_pending.push_back(act);
      end
      default: ;
    endcase
  endtask

  // Drive one cycle of host, firewall and switch stimulus
  task automatic drive_inputs();
    int seen_credit;
    req_valid = 1'b0;
    rsp_credit = 1'b0;
    bind_valid = 1'b0;
    sw_match = 1'b0;
    sw_rsp_valid = 1'b0;
    seen_credit = req_credit ? 1 : 0;

    // Raise the reset requests as planned. The port registers its input, so the input
    // counts as a request one cycle after it was driven.
    port_rst_seen = port_rst;
    port_rst = rst_in_plan;
    rst_req = rst_req_plan;
    rst_drain = rst_drain_plan;
    rst_seen = port_rst_seen || rst_req;

    // A beat while the reset is requested or active is discarded
    if (in_reset || rst_seen) begin
      if (junk_in_reset && next_rand() % 4 == 0) begin
        req_valid = 1'b1;
        req = '0;
        req.opcode = hf_opcode_e'(next_rand() % 8);
        req.tag = HF_TAG_W'(next_rand());
        n_junk++;
      end
    end else if (sending && !expect_fatal && host_credits > 0 && next_rand() % 3 != 0) begin
      int tag;
      int tries;
      tries = 0;
      do begin
        tag = force_tag >= 0 ? force_tag : rand_range(0, tag_span - 1);
        tries++;
      end while (outstanding[tag] >= 0 && tries < 50);
      if (outstanding[tag] < 0) begin
        inst_t item;
        item.tag = HF_TAG_W'(tag);
        item.opcode = hf_opcode_e'(next_rand() % 3);
        if (force_opcode >= 0) item.opcode = hf_opcode_e'(force_opcode);
        item.gen = model_gen[tag];
        item.req = '0;
        item.req.opcode = item.opcode;
        item.req.tag = HF_TAG_W'(tag);
        item.req.addr = HF_HOST_LINE_W'({next_rand(), next_rand()});
        item.req.mask = item.opcode == HF_OP_WR ? '1 : {next_rand(), next_rand() | 32'h1};
        item.req.poison = next_rand() % 16 == 0;
        for (int i = 0; i < HF_DATA_W / 32; i++) item.req.data[32*i+:32] = next_rand();
        item.accept_cycle = cycle;
        item.bind_cycle = -1;
        item.done = 1'b0;
        item.err_sent = 1'b0;
        item.err_status = HF_ST_OK;
        item.rsp_status = HF_ST_OK;
        insts.push_back(item);
        outstanding[tag] = insts.size() - 1;
        accepted.push_back(insts.size() - 1);
        req_valid = 1'b1;
        req = item.req;
        host_credits--;
        n_accepted++;
      end
    end
    host_credits += seen_credit;
    check(host_credits + accepted.size() <= Depth, "host holds more credits than slots");

    // Return response credits unless withheld. Those given while the reset
    // is requested or active are dropped by the port.
    if (in_reset || rst_seen) begin
      rsp_credit = next_rand() % 3 == 0;
    end else if (!withhold && port_credits < CreditMax &&
                 next_rand() % (trickle ? 16 : 2) == 0) begin
      rsp_credit = 1'b1;
      port_credits++;
    end

    pipe_ready = !pipe_hold && next_rand() % 4 != 0;

    // Bind one due entry
    for (int i = 0; i < actions.size(); i++) begin
      if (actions[i].due <= cycle && free_pool.size() != 0) begin
        action_t act;
        int id;
        act = actions[i];
        actions.delete(i);
        id = act.inst;
        act.entry = free_pool.pop_front();
        bind_valid = 1'b1;
        bind_tag = insts[id].tag;
        bind_gen = act.gen;
        bind_entry = act.entry;
        if (!insts[id].done && act.gen == insts[id].gen && insts[id].bind_cycle < 0 &&
            cycle - insts[id].accept_cycle < min_timeout()) begin
          insts[id].bind_cycle = cycle;
        end
        begin
          sw_item_t item;
          item.arrival = cycle + act.rsp_delay;
          item.inst = id;
          item.rsp = '0;
          item.rsp.kind = insts[id].opcode == HF_OP_RD ? HF_RSP_DATA : HF_RSP_CPL;
          item.rsp.tag = insts[id].tag;
          item.rsp.gen = act.gen;
          item.rsp.entry = act.entry;
          item.rsp.status = next_rand() % 10 == 0 ? HF_ST_MEM_ERR : HF_ST_OK;
          item.rsp.poison = next_rand() % 8 == 0;
          for (int w = 0; w < HF_DATA_W / 32; w++) item.rsp.data[32*w+:32] = next_rand();
          sw_ready.push_back(item);
        end
        break;
      end
    end

    // Offer one due error response, held until taken
    if (err_taken) begin
      err_valid = 1'b0;
      err_taken = 1'b0;
    end
    if (!err_valid && err_pending.size() != 0 && err_pending[0].due <= cycle) begin
      err_valid = 1'b1;
      err.tag = insts[err_pending[0].inst].tag;
      err.gen = err_pending[0].gen;
      err.status = err_pending[0].status;
    end

    // Match a ready response when the port is open
    if (sw_open && (trickle || next_rand() % 3 != 0)) begin
      for (int i = 0; i < sw_ready.size(); i++) begin
        if (sw_ready[i].arrival <= cycle) begin
          sw_item_t item;
          item = sw_ready[i];
          sw_ready.delete(i);
          item.arrival = cycle + rand_range(2, 4);
          if (item.arrival <= last_arrival) item.arrival = last_arrival + 1;
          last_arrival = item.arrival;
          sw_flight.push_back(item);
          sw_match = 1'b1;
          break;
        end
      end
    end

    // Deliver the response matched earlier. Its answer appears two cycles later.
    due_sw_valid = last_sw_valid;
    due_sw_inst = last_sw_inst;
    due_sw_rsp = last_sw_rsp;
    last_sw_valid = 1'b0;
    if (sw_flight.size() != 0 && sw_flight[0].arrival == cycle) begin
      sw_item_t item;
      item = sw_flight.pop_front();
      sw_rsp_valid = 1'b1;
      sw_rsp = item.rsp;
      last_sw_valid = 1'b1;
      last_sw_inst = item.inst;
      last_sw_rsp = item.rsp;
      backs.push_back('{due: cycle + 1, entry: item.rsp.entry});
    end

    if (rst_seen && !in_reset) start_reset_model();
    pipe_idle = actions.size() == 0 && err_pending.size() == 0 && !err_valid;
  endtask

  // Model the transfers of the coming edge
  task automatic settle_transfers();
    #1;
    if (pipe_valid && pipe_ready) begin
      int id;
      bit stale;
      check(accepted.size() != 0, "pipeline output without a request");
      if (accepted.size() != 0) begin
        id = accepted.pop_front();
        check(
            pipe.opcode == insts[id].req.opcode && pipe.tag == insts[id].req.tag &&
              pipe.addr == insts[id].req.addr && pipe.mask == insts[id].req.mask &&
              pipe.poison == insts[id].req.poison && pipe.data == insts[id].req.data &&
              pipe.gen == insts[id].gen && !pipe.dec_err && pipe.subch == '0 && pipe.line == '0 &&
              pipe.perm == '0,
            $sformatf("tag %0d: pipeline request mismatch", insts[id].tag));
        chk_tag = pipe.tag;
        #1;
        stale = !chk_busy || chk_gen != pipe.gen;
        if (insts[id].done && !(in_reset && cycle == rst_cycle)) begin
          check(stale, $sformatf("tag %0d: answered request still looks live", insts[id].tag));
        end else if (cycle - insts[id].accept_cycle < min_timeout()) begin
          check(!stale, $sformatf("tag %0d: live request looks stale", insts[id].tag));
        end
        if (stale) n_stale_pops++;
        if (!expect_fatal && !in_reset) plan_request(id, stale);
      end
    end
    if (err_valid && err_ready) begin
      action_t act;
      int id;
      err_taken = 1'b1;
      act = err_pending.pop_front();
      id = act.inst;
      if (!insts[id].done && act.gen == insts[id].gen) begin
        insts[id].err_sent   = 1'b1;
        insts[id].err_status = act.status;
      end else begin
        n_stale_err++;
      end
    end
  endtask

  // Probe a tag through the stale lookup while the port is in reset. It must
  // be free with its generation stepped.
  task automatic probe_reset_tag(int tag);
    chk_tag = HF_TAG_W'(tag);
    #1;
    check(!chk_busy && chk_gen == model_gen[tag], $sformatf(
          "tag %0d: generation %0d in port reset, expected %0d", tag, chk_gen, model_gen[tag]));
  endtask

  // Probe an outstanding tag once in the fatal state, where the tag table
  // stands still. A request can time out just before the port turns fatal,
  // and its timeout response is then dropped with the rest, so the model
  // steps the generation here when the lookup shows the timeout. The age at
  // the fatal state must allow the timeout, or forbid it.
  task automatic probe_fatal_tag(int tag);
    int id;
    int age;
    id = outstanding[tag];
    if (id < 0 || fatal_probed[tag]) return;
    fatal_probed[tag] = 1'b1;
    age = fatal_cycle - insts[id].accept_cycle;
    chk_tag = HF_TAG_W'(tag);
    #1;
    if (chk_gen == insts[id].gen + 1'b1) begin
      check(age > min_timeout(), $sformatf(
            "tag %0d: timed out %0d cycles after acceptance", tag, age));
      model_gen[tag] = model_gen[tag] + 1'b1;
      n_fatal_timeouts++;
    end else begin
      check(chk_gen == insts[id].gen && age <= max_timeout(), $sformatf(
            "tag %0d: generation %0d in the fatal state %0d cycles after acceptance, expected %0d",
            tag,
            chk_gen,
            age,
            insts[id].gen
            ));
    end
  endtask

  // Probe one tag per cycle through the stale lookup. A request past its
  // deadline must no longer look live, whether or not its answer can leave.
  task automatic probe_deadline();
    int tag;
    int id;
    if (in_reset && cycle > rst_cycle && cycle - rst_cycle <= 64) begin
      probe_reset_tag((cycle - rst_cycle - 1) * 4 + rst_cycle % 4);
      return;
    end
    if (expect_fatal && !in_reset) begin
      if (cycle >= fatal_from) probe_fatal_tag(cycle % HF_TAGS);
      return;
    end
    if (expect_fatal || in_reset || ticks == '0) return;
    tag = cycle % HF_TAGS;
    id  = outstanding[tag];
    if (id < 0 || insts[id].done || cycle - insts[id].accept_cycle <= max_timeout()) return;
    chk_tag = HF_TAG_W'(tag);
    #1;
    check(!chk_busy || chk_gen != insts[id].gen, $sformatf(
          "tag %0d: still live %0d cycles after acceptance", tag, cycle - insts[id].accept_cycle));
    n_deadline_probes++;
  endtask

  task automatic step();
    @(negedge clk);
    cycle++;
    observe_outputs();
    drive_inputs();
    settle_transfers();
    probe_deadline();
  endtask

  // Run until every request is answered and every response is back
  task automatic drain(int limit);
    int start;
    start = cycle;
    sending = 1'b0;
    withhold = 1'b0;
    pipe_hold = 1'b0;
    trickle = 1'b0;
    while ((accepted.size() != 0 || actions.size() != 0 || err_pending.size() != 0 ||
            sw_ready.size() != 0 || sw_flight.size() != 0 || backs.size() != 0 ||
            last_sw_valid || due_sw_valid || err_valid || count_outstanding() != 0) &&
           cycle - start < limit) begin
      step();
    end
    check(count_outstanding() == 0, $sformatf("%0d requests never answered", count_outstanding()));
    check(free_pool.size() == 1024, $sformatf(
          "%0d responses never came back", 1024 - free_pool.size()));
  endtask

  function automatic int count_outstanding();
    int count;
    count = 0;
    for (int t = 0; t < HF_TAGS; t++) if (outstanding[t] >= 0) count++;
    return count;
  endfunction

  // Wait for one request to be answered
  task automatic wait_done(int id, int limit);
    int start;
    start = cycle;
    while (!insts[id].done && cycle - start < limit) step();
    check(insts[id].done, $sformatf("tag %0d never answered", insts[id].tag));
  endtask

  // Send one request with a given tag
  task automatic send_one(int tag, output int id);
    while (host_credits == 0) step();
    force_tag = tag;
    sending = 1'b1;
    id = insts.size();
    while (insts.size() == id) step();
    sending   = 1'b0;
    force_tag = -1;
    check(insts[id].tag == HF_TAG_W'(tag), "directed tag not drawn");
  endtask

  // Time a tag out in the ingress queue and reuse it at once. Bind and
  // response delays are fixed so that the stale answers reach the port either
  // while the new request is bound or after it has been answered, whatever the
  // seed. From IngressDepth timeouts on, the timed-out requests are let out of
  // the queue before it fills, and their answers are held back until the new
  // request has been accepted. At 32 timeouts the new request has the first
  // one's generation again, so only the tag's bound entry tells the two apart.
  // The held answers then reach the port while the new request waits in the
  // queue (stale first) or once it is bound and before its own answer.
  task automatic directed_reuse(int tag, int timeouts, bit stale_first, hf_opcode_e opcode);
    int ids[$];
    int id;
    int data_before;
    int discards_before;
    bit wrap;
    wrap = timeouts >= int'(Depth);
    $display("host_port: %s tag %0d reused after %0d timeouts, stale answers %s", opcode.name(),
             tag, timeouts, stale_first ? "first" : "last");
    pipe_hold = 1'b1;
    force_opcode = int'(opcode);
    force_stale = PLAN_STALE_BIND;
    force_fresh = PLAN_ALLOC;
    force_bind_delay = 1;
    force_stale_delay = wrap ? StaleHold : stale_first ? 4 : 200;
    force_fresh_delay = stale_first && !wrap ? 120 : wrap && !stale_first ? 200 : 4;
    for (int i = 0; i < timeouts; i++) begin
      send_one(tag, id);
      ids.push_back(id);
      wait_done(id, 4 * int'(prescale) * int'(ticks));
      check(
          insts[id].done && insts[id].rsp_status == HF_ST_TIMEOUT &&
            insts[id].gen == model_gen[insts[id].tag] - 1'b1,
          $sformatf("request %0d of tag %0d did not time out", i, tag));
      if (wrap && (accepted.size() >= int'(Depth) - 1 || i == timeouts - 1)) release_queue();
    end
    send_one(tag, id);
    ids.push_back(id);
    check(model_gen[insts[id].tag] == insts[ids[0]].gen + HF_GEN_W'(timeouts),
          "generation did not advance per timeout");
    if (wrap) begin
      check(insts[id].gen == insts[ids[timeouts-32]].gen, $sformatf(
            "new request's generation %0d differs from that of request %0d",
            insts[id].gen,
            timeouts - 32
            ));
      check(held_answers(tag, id) == timeouts, $sformatf(
            "%0d of %0d stale answers held", held_answers(tag, id), timeouts));
    end

    // Let the stale answers in while the new request waits in the queue
    data_before = n_data;
    discards_before = n_discards;
    if (wrap && stale_first) release_held(tag, id);

    // Release the queue and wait for the new request
    pipe_hold = 1'b0;
    if (wrap && !stale_first) begin
      while (insts[id].bind_cycle < 0 && !insts[id].done && cycle - insts[id].accept_cycle < 200) begin
        step();
      end
      check(insts[id].bind_cycle >= 0 && !insts[id].done, "new request not bound in time");
      release_held(tag, id);
      check(!insts[id].done, "new request answered before the stale answers arrived");
    end
    wait_done(id, 2000);
    check(insts[id].rsp_status == HF_ST_OK || insts[id].rsp_status == HF_ST_MEM_ERR, $sformatf(
          "reused tag answered with status %0d", insts[id].rsp_status));
    check(n_data - data_before == 1, "reused tag not answered by its own data");
    if (stale_first) begin
      check(n_discards - discards_before == timeouts, $sformatf(
            "%0d of %0d stale answers discarded before the new one",
            n_discards - discards_before,
            timeouts
            ));
    end
    force_opcode = -1;
    force_stale = -1;
    force_fresh = -1;
    force_bind_delay = -1;
    force_stale_delay = -1;
    force_fresh_delay = -1;
    drain(4000);
    check(n_discards - discards_before == timeouts, $sformatf(
          "%0d of %0d stale answers discarded", n_discards - discards_before, timeouts));
    check(n_data - data_before == 1, "stale answer delivered");
  endtask

  // Let every timed-out request out of the ingress queue, then hold it again
  task automatic release_queue();
    int start;
    start = cycle;
    pipe_hold = 1'b0;
    while ((accepted.size() != 0 || actions.size() != 0) && cycle - start < 200) step();
    check(accepted.size() == 0 && actions.size() == 0,
          "timed-out requests stuck in the ingress queue");
    pipe_hold = 1'b1;
  endtask

  // Stale answers of a tag waiting at the switch, other than the newest request's
  function automatic int held_answers(int tag, int newest);
    int count;
    count = 0;
    foreach (sw_ready[i]) begin
      if (insts[sw_ready[i].inst].tag == HF_TAG_W'(tag) && sw_ready[i].inst != newest) count++;
    end
    return count;
  endfunction

  // Make the held stale answers due now and wait until the port has taken them
  task automatic release_held(int tag, int newest);
    int start;
    int held;
    start = cycle;
    foreach (sw_ready[i]) begin
      if (insts[sw_ready[i].inst].tag == HF_TAG_W'(tag) && sw_ready[i].inst != newest) begin
        sw_ready[i].arrival = cycle;
      end
    end
    held = held_answers(tag, newest);
    while ((held != 0 || sw_flight.size() != 0) && cycle - start < 400) begin
      step();
      held = held_answers(tag, newest);
    end
    check(held == 0 && sw_flight.size() == 0, "stale answers still waiting at the switch");
  endtask

  // Time out more tags than the local response queue holds while the host
  // withholds response credits, then return the credits. Every request must
  // be answered by a timeout, and its late switch response discarded.
  task automatic directed_withheld(int count);
    int ids[$];
    int tags[$];
    int id;
    int start;
    int data_before;
    int timeouts_before;
    int discards_before;
    int responses_before;
    int last_accept;
    $display("host_port: %0d timeouts with response credits withheld at cycle %0d", count, cycle);
    apply_reset(3);
    withhold = 1'b1;
    force_fresh = PLAN_ALLOC;

    // Spend the credit returned after reset
    send_one(255, id);
    wait_done(id, 2000);
    check(insts[id].rsp_status == HF_ST_OK || insts[id].rsp_status == HF_ST_MEM_ERR,
          "first request not answered by its data");
    check(port_credits == 0, "port still holds a response credit");

    // Accept the requests on distinct tags in a shuffled order
    for (int t = 0; t < 255; t++) tags.push_back(t);
    for (int i = tags.size() - 1; i > 0; i--) begin
      int other;
      int swap;
      other = rand_range(0, i);
      swap = tags[i];
      tags[i] = tags[other];
      tags[other] = swap;
    end
    responses_before = n_responses;
    for (int i = 0; i < count; i++) begin
      send_one(tags[i], id);
      ids.push_back(id);
    end
    last_accept = insts[ids[count-1]].accept_cycle;

    // Hold the credits until every deadline has passed
    while (cycle - last_accept <= max_timeout() + HF_TAGS) step();
    check(n_responses == responses_before, "response sent without a credit");
    check(sw_ready.size() + sw_flight.size() == count, $sformatf(
          "%0d of %0d switch responses waiting", sw_ready.size() + sw_flight.size(), count));
    foreach (ids[i]) begin
      chk_tag = insts[ids[i]].tag;
      #1;
      check(!chk_busy && chk_gen == insts[ids[i]].gen + 1'b1, $sformatf(
            "tag %0d: not timed out at its deadline", insts[ids[i]].tag));
    end

    // Return the credits and collect the answers
    data_before = n_data;
    timeouts_before = n_timeouts;
    discards_before = n_discards;
    withhold = 1'b0;
    start = cycle;
    foreach (ids[i]) wait_done(ids[i], 4000 - (cycle - start));
    foreach (ids[i]) begin
      check(insts[ids[i]].rsp_status == HF_ST_TIMEOUT, $sformatf(
            "tag %0d: answered with status %0d instead of a timeout",
            insts[ids[i]].tag,
            insts[ids[i]].rsp_status
            ));
    end
    check(n_timeouts - timeouts_before == count, $sformatf(
          "%0d of %0d requests timed out", n_timeouts - timeouts_before, count));
    force_fresh = -1;
    drain(6000);
    check(n_data == data_before, "late switch response delivered");
    check(n_discards - discards_before == count, $sformatf(
          "%0d of %0d late switch responses discarded", n_discards - discards_before, count));
    $display("host_port: %0d timeouts sent in %0d cycles after the credits returned", count,
             cycle - start);
  endtask

  // Time out single requests and check the cycle of each timeout response
  // against the sweep order that the microarchitecture description gives.
  // Cycle n counts the edges since rst_ni rose. The tag is due at its first
  // visit, in a cycle n with (n - 1) mod 256 equal to the tag, that comes at
  // least two cycles after acceptance and sees the timeout in ticks of
  // floor(n / prescale). The response leaves three cycles after that visit.
  task automatic directed_sweep(int count);
    int id;
    int tag;
    int accept;
    int visit;
    $display("host_port: %0d timeouts timed against the sweep at cycle %0d", count, cycle);
    apply_reset(3);
    pipe_hold = 1'b1;
    for (int i = 0; i < count; i++) begin
      // Vary the acceptance against the sweep and the tick
      repeat (rand_range(0, 300)) step();
      while (port_credits == 0) step();
      tag = rand_range(0, HF_TAGS - 1);
      send_one(tag, id);

      // Find the visit that times the tag out
      accept = insts[id].accept_cycle - release_cycle;
      visit  = accept + 2;
      while ((visit - 1) % HF_TAGS != tag ||
             visit / int'(prescale) - accept / int'(prescale) < int'(ticks)) begin
        visit++;
      end

      wait_done(id, max_timeout() + 16);
      check(insts[id].rsp_status == HF_ST_TIMEOUT, $sformatf(
            "tag %0d: answered with status %0d instead of a timeout", tag, insts[id].rsp_status));
      check(cycle - release_cycle == visit + 3, $sformatf(
            "tag %0d accepted in cycle %0d: timeout response in cycle %0d, expected %0d",
            tag,
            accept,
            cycle - release_cycle,
            visit + 3
            ));
    end
    pipe_hold = 1'b0;
    drain(4000);
  endtask

  // Time out one request with a limit near the wrap of the 16-bit tick age
  // at one tick a cycle. The port takes a limit above TicksCap as TicksCap,
  // so the request must time out at the first visit of its tag with an age
  // of at least TicksCap, before the age can wrap.
  task automatic directed_long_timeout(int limit);
    int id;
    int tag;
    int accept;
    int visit;
    int due_age;
    logic [HF_TIMEOUT_W-1:0] prescale_before;
    logic [HF_TIMEOUT_W-1:0] ticks_before;
    $display("host_port: timeout of %0d ticks at one tick a cycle, at cycle %0d", limit, cycle);
    prescale_before = prescale;
    ticks_before = ticks;
    prescale = 16'd1;
    ticks = HF_TIMEOUT_W'(limit);
    due_age = due_ticks();
    apply_reset(3);
    pipe_hold = 1'b1;
    tag = rand_range(0, HF_TAGS - 1);
    send_one(tag, id);
    accept = insts[id].accept_cycle - release_cycle;
    visit  = accept + 2;
    while ((visit - 1) % HF_TAGS != tag || visit - accept < due_age) visit++;
    wait_done(id, 65536 + 2 * HF_TAGS);
    check(insts[id].done && insts[id].rsp_status == HF_ST_TIMEOUT, $sformatf(
          "tag %0d: no timeout of a %0d-tick limit", tag, limit));
    check(!insts[id].done || cycle - release_cycle == visit + 3, $sformatf(
          "tag %0d accepted in cycle %0d: timeout response in cycle %0d, expected %0d",
          tag,
          accept,
          cycle - release_cycle,
          visit + 3
          ));
    pipe_hold = 1'b0;
    drain(4000);
    prescale = prescale_before;
    ticks = ticks_before;
  endtask

  // Directed hazards drive the port cycle by cycle without the traffic
  // model. Each starts from a reset, and the model is reset after them.
  task automatic hz_cycle();
    @(negedge clk);
    cycle++;
    req_valid = 1'b0;
    rsp_credit = 1'b0;
    bind_valid = 1'b0;
    sw_match = 1'b0;
    sw_rsp_valid = 1'b0;
    pipe_ready = 1'b0;
    if (err_valid && err_taken) err_valid = 1'b0;
    err_taken = 1'b0;
  endtask

  // Mark an offered error taken at the coming edge
  task automatic hz_settle();
    #1;
    if (err_valid && err_ready) err_taken = 1'b1;
  endtask

  // Reset the port, collect its request credits and give it response credits
  task automatic hz_start(int rsp_credits);
    int credits;
    apply_reset(3);
    pipe_idle = 1'b1;
    credits   = 0;
    for (int i = 0; i < int'(Depth) + 8; i++) begin
      hz_cycle();
      if (req_credit) credits++;
      rsp_credit = i < rsp_credits;
      hz_settle();
    end
    check(credits == int'(Depth), $sformatf("hazard setup: %0d request credits", credits));
    check(!fatal, "hazard setup: fatal");
  endtask

  // Drive one request beat in the current cycle
  task automatic hz_beat(int tag, hf_opcode_e opcode);
    req_valid = 1'b1;
    req = '0;
    req.opcode = opcode;
    req.tag = HF_TAG_W'(tag);
    req.mask = '1;
    req.addr = HF_HOST_LINE_W'(tag * 64);
  endtask

  // Take the next request from the ingress queue and return its generation
  task automatic hz_pop(int tag, output logic [HF_GEN_W-1:0] gen);
    int start;
    start = cycle;
    while (!pipe_valid && cycle - start < 20) begin
      hz_cycle();
      hz_settle();
    end
    check(pipe_valid && pipe.tag == HF_TAG_W'(tag), $sformatf("tag %0d: not queued", tag));
    gen = pipe.gen;
    pipe_ready = 1'b1;
    hz_settle();
    hz_cycle();
  endtask

  // Match a response at the switch once the port is open
  task automatic hz_match();
    int start;
    start = cycle;
    while (!sw_open && cycle - start < 20) begin
      hz_cycle();
      hz_settle();
    end
    check(sw_open, "port closed to the switch");
    sw_match = 1'b1;
    hz_settle();
    hz_cycle();
  endtask

  // Drive a switch response in the current cycle
  task automatic hz_switch(int tag, logic [HF_GEN_W-1:0] gen, int entry);
    sw_rsp_valid = 1'b1;
    sw_rsp = '0;
    sw_rsp.kind = HF_RSP_DATA;
    sw_rsp.tag = HF_TAG_W'(tag);
    sw_rsp.gen = gen;
    sw_rsp.entry = HF_ENTRY_W'(entry);
    sw_rsp.status = HF_ST_OK;
    sw_rsp.data = {HF_DATA_W / 32{32'hc0de_0000 + 32'(tag)}};
  endtask

  // Count the responses of a tag by status over the next cycles
  task automatic hz_collect(int tag, int cycles, output int ok, output int errors,
                            output int timeouts, output int first);
    ok = 0;
    errors = 0;
    timeouts = 0;
    first = -1;
    for (int i = 0; i < cycles; i++) begin
      if (rsp_valid && rsp.tag == HF_TAG_W'(tag)) begin
        if (first < 0) first = cycle;
        if (rsp.status == HF_ST_OK) ok++;
        else if (rsp.status == HF_ST_TIMEOUT) timeouts++;
        else errors++;
      end
      hz_settle();
      hz_cycle();
    end
  endtask

  // Reuse a tag in the cycle in which its response appears, or one cycle
  // earlier. The switch response given in cycle s appears in s + 2.
  task automatic hazard_reuse(bit early);
    logic [HF_GEN_W-1:0] gen;
    logic [HF_GEN_W-1:0] gen_again;
    int s;
    int fatal_rise;
    bit queued;
    $display("host_port: tag reused %s at cycle %0d",
             early ? "one cycle before its response" : "in the cycle of its response", cycle);
    hz_start(4);
    hz_beat(21, HF_OP_RD);
    hz_settle();
    hz_cycle();
    hz_pop(21, gen);
    bind_valid = 1'b1;
    bind_tag   = 8'd21;
    bind_gen   = gen;
    bind_entry = HF_ENTRY_W'(300);
    hz_settle();
    hz_cycle();
    hz_match();
    hz_cycle();
    s = cycle;
    hz_switch(21, gen, 300);
    hz_settle();
    hz_cycle();
    if (early) hz_beat(21, HF_OP_WR_PTL);
    hz_settle();
    hz_cycle();
    check(rsp_valid && rsp.tag == 8'd21 && rsp.status == HF_ST_OK && cycle == s + 2,
          "switch response not answered two cycles later");
    if (!early) hz_beat(21, HF_OP_WR_PTL);
    fatal_rise = -1;
    queued = 1'b0;
    for (int i = 0; i < 12; i++) begin
      if (fatal && fatal_rise < 0) fatal_rise = cycle;
      if (pipe_valid && pipe.tag == 8'd21) begin
        queued = 1'b1;
        gen_again = pipe.gen;
      end
      hz_settle();
      hz_cycle();
    end
    if (early) begin
      check(fatal_rise == s + 3, $sformatf(
            "early reuse in cycle %0d: fatal from %0d", s + 1, fatal_rise));
      check(!queued, "early reuse queued");
    end else begin
      check(fatal_rise < 0, "reuse in the response cycle raised fatal");
      check(queued && gen_again == gen, "reuse in the response cycle not queued");
    end
  endtask

  // Let a switch response reach the port two cycles before its tag's timeout
  // visit, one cycle before it or in the visit. Only the first is delivered.
  // The others are dropped, and the timeout response leaves three cycles
  // after the visit. The tag is picked so that the visit comes 60 cycles
  // after the beat, at one tick a cycle and a limit of 40 ticks.
  task automatic hazard_timeout(int lead);
    logic [HF_TAG_W-1:0] tag;
    logic [HF_GEN_W-1:0] gen;
    int visit;
    int ok;
    int errors;
    int timeouts;
    int first;
    int backs_seen;
    $display("host_port: switch response %0d cycles before its timeout visit at cycle %0d", lead,
             cycle);
    prescale = 16'd1;
    ticks = 16'd40;
    hz_start(4);
    visit = cycle - release_cycle + 60;
    tag   = HF_TAG_W'(visit - 1);
    hz_beat(int'(tag), HF_OP_RD);
    hz_settle();
    hz_cycle();
    hz_pop(int'(tag), gen);
    bind_valid = 1'b1;
    bind_tag   = tag;
    bind_gen   = gen;
    bind_entry = HF_ENTRY_W'(77);
    hz_settle();
    hz_cycle();
    hz_match();
    while (cycle - release_cycle < visit - lead) begin
      hz_settle();
      hz_cycle();
    end
    hz_switch(int'(tag), gen, 77);
    backs_seen = 0;
    hz_settle();
    hz_cycle();
    if (rsp_back) backs_seen++;
    hz_collect(int'(tag), 12, ok, errors, timeouts, first);
    check(backs_seen == 1, "response not counted back in the cycle after it arrived");
    if (lead >= 2) begin
      check(
          ok == 1 && timeouts == 0 && errors == 0 && first == release_cycle + visit - lead + 2,
          $sformatf(
          "lead %0d: %0d data, %0d timeouts in cycle %0d", lead, ok, timeouts, first - release_cycle
          ));
    end else begin
      check(ok == 0 && timeouts == 1 && errors == 0 && first == release_cycle + visit + 3,
            $sformatf(
            "lead %0d: %0d data, %0d timeouts in cycle %0d, visit %0d",
            lead,
            ok,
            timeouts,
            first - release_cycle,
            visit
            ));
    end
    check(!fatal, "fatal after the timeout race");
    prescale = 16'd256;
    ticks = 16'd3;
  endtask

  // Bind and error of one tag in the same cycle, the error first or the bind
  // first. A bound tag drops the error and is answered by the switch, and a
  // tag with an error pending ignores the bind and drops the switch response.
  task automatic hazard_bind_err(int err_delay);
    logic [HF_GEN_W-1:0] gen;
    int ok;
    int errors;
    int timeouts;
    $display("host_port: error %0d cycles after the bind of its tag at cycle %0d", err_delay,
             cycle);
    hz_start(4);
    hz_beat(33, HF_OP_WR_PTL);
    hz_settle();
    hz_cycle();
    hz_pop(33, gen);
    hz_match();
    ok = 0;
    errors = 0;
    timeouts = 0;
    for (int i = 0; i < 24; i++) begin
      if (rsp_valid && rsp.tag == 8'd33) begin
        if (rsp.status == HF_ST_OK && rsp.kind == HF_RSP_CPL) ok++;
        else if (rsp.status == HF_ST_PERM_ERR && rsp.kind == HF_RSP_CPL) errors++;
        else timeouts++;
      end
      if (i == 1 + err_delay) begin
        err_valid = 1'b1;
        err = '0;
        err.tag = 8'd33;
        err.gen = gen;
        err.status = HF_ST_PERM_ERR;
        check(err_ready, "error stage not ready");
      end
      if (i == 1) begin
        bind_valid = 1'b1;
        bind_tag   = 8'd33;
        bind_gen   = gen;
        bind_entry = HF_ENTRY_W'(512);
      end
      if (i == 8) begin
        hz_switch(33, gen, 512);
        sw_rsp.kind = HF_RSP_CPL;
      end
      hz_settle();
      hz_cycle();
    end
    if (err_delay < 0) begin
      check(ok == 0 && errors == 1 && timeouts == 0, $sformatf(
            "error ahead of the bind: %0d completions, %0d errors, %0d others", ok, errors, timeouts
            ));
    end else begin
      check(ok == 1 && errors == 0 && timeouts == 0, $sformatf(
            "error %0d cycles after the bind: %0d completions, %0d errors, %0d others",
            err_delay,
            ok,
            errors,
            timeouts
            ));
    end
    check(!fatal, "fatal after bind and error");
  endtask

  // Give request beats around the cycle in which a port reset is requested.
  // A beat in the cycle before t is checked in t and discarded without a
  // protocol check, and a beat one cycle earlier is still accepted.
  task automatic hazard_reset_beat(bit by_register);
    bit seen_kept;
    bit seen_dropped;
    $display("host_port: request beats before a port reset by %s at cycle %0d",
             by_register ? "register" : "input", cycle);
    hz_start(2);
    hz_beat(40, HF_OP_RD);
    hz_settle();
    hz_cycle();
    hz_beat(41, hf_opcode_e'(5));
    if (!by_register) port_rst = 1'b1;
    hz_settle();
    hz_cycle();
    port_rst = 1'b0;
    rst_req = by_register;
    seen_kept = 1'b0;
    seen_dropped = 1'b0;
    for (int i = 0; i < 20; i++) begin
      if (i == 1) check(rst_active, "port reset not active at t + 1");
      check(!fatal, "fatal from a beat before t");
      if (pipe_valid) begin
        if (pipe.tag == 8'd40) seen_kept = 1'b1;
        if (pipe.tag == 8'd41) seen_dropped = 1'b1;
        pipe_ready = 1'b1;
      end
      hz_settle();
      hz_cycle();
      rst_req = 1'b0;
    end
    check(seen_kept, "beat two cycles before t not accepted");
    check(!seen_dropped, "beat in the cycle before t accepted");
  endtask

  // Request a port reset by register in the cycle of the sweep visit that
  // would time a tag out. The reset wins, so the old tag gets no response,
  // and it is free with a stepped generation once the port has left.
  task automatic hazard_reset_timeout();
    logic [HF_TAG_W-1:0] tag;
    logic [HF_GEN_W-1:0] gen;
    logic [HF_GEN_W-1:0] gen_again;
    int visit;
    int answers;
    int credits;
    int start;
    bit queued;
    bit fatal_seen;
    $display("host_port: port reset in the timeout visit of a due tag at cycle %0d", cycle);
    prescale = 16'd1;
    ticks = 16'd1;
    hz_start(4);
    visit = cycle - release_cycle + 60;
    tag   = HF_TAG_W'(visit - 1);
    hz_beat(int'(tag), HF_OP_RD);
    hz_settle();
    hz_cycle();
    hz_pop(int'(tag), gen);
    while (cycle - release_cycle < visit) begin
      hz_settle();
      hz_cycle();
    end

    // Request the reset in the visit and let the port leave
    rst_req = 1'b1;
    answers = 0;
    fatal_seen = 1'b0;
    start = cycle;
    do begin
      if (rsp_valid && rsp.tag == tag) answers++;
      if (cycle > start) check(!rsp_valid || !rst_active, "response during the port reset");
      if (cycle == start + 1) check(rst_active, "port reset not active at t + 1");
      if (fatal) fatal_seen = 1'b1;
      hz_settle();
      hz_cycle();
      rst_req = 1'b0;
    end while ((cycle <= start + 1 || rst_active) && cycle - start < 200);
    check(!rst_active, "port never left reset");

    // Collect the fresh credits and give response credits
    credits = 0;
    for (int i = 0; i < int'(Depth) + 8; i++) begin
      if (req_credit) credits++;
      if (rsp_valid && rsp.tag == tag) answers++;
      rsp_credit = i < 4;
      hz_settle();
      hz_cycle();
    end
    check(credits == int'(Depth), $sformatf("%0d fresh credits after the reset", credits));

    // Reuse the tag
    hz_beat(int'(tag), HF_OP_WR);
    hz_settle();
    hz_cycle();
    queued = 1'b0;
    for (int i = 0; i < 12; i++) begin
      if (fatal) fatal_seen = 1'b1;
      if (rsp_valid && rsp.tag == tag) answers++;
      if (pipe_valid && pipe.tag == tag && !queued) begin
        queued = 1'b1;
        gen_again = pipe.gen;
        pipe_ready = 1'b1;
      end
      hz_settle();
      hz_cycle();
    end
    check(answers == 0, $sformatf("old tag answered %0d times across the reset", answers));
    check(!fatal_seen, "fatal from the reset in the timeout visit");
    check(queued && gen_again == gen + 1'b1, "tag not reused with the next generation");
    prescale = 16'd256;
    ticks = 16'd3;
  endtask

  // Shuffle a fixed mix of windows, so that every seed gets the same amount
  // of free traffic and of each stress mode. Two in five windows are free,
  // and every mode runs with both tag spans.
  task automatic plan_windows(output window_t windows[$]);
    windows.delete();
    for (int i = 0; i < WindowsPerRound; i++) begin
      window_t window;
      window.span = i % 2 == 0 ? 16 : 256;
      if (i < FreeWindows) window.mode = MODE_FREE;
      else window.mode = mode_e'(1 + (i - FreeWindows) % 3);
      windows.push_back(window);
    end
    for (int i = windows.size() - 1; i > 0; i--) begin
      int other;
      window_t swap;
      other = rand_range(0, i);
      swap = windows[i];
      windows[i] = windows[other];
      windows[other] = swap;
    end
  endtask

  // Put the port into the fatal state one way
  task automatic directed_fatal(fatal_e kind);
    int start;
    int busy_tag;
    $display("host_port: fatal case %s at cycle %0d", kind.name(), cycle);
    apply_reset(3);
    tag_span  = 64;
    withhold  = 1'b0;
    pipe_hold = 1'b0;
    sending   = 1'b1;
    repeat (300) step();

    // Use up every credit for the no-credit case, else keep two in hand
    start = cycle;
    if (kind == FATAL_NO_CREDIT) begin
      pipe_hold = 1'b1;
      while (accepted.size() < Depth && cycle - start < 500) step();
      check(accepted.size() == Depth, "ingress credits missing");
    end else begin
      while (host_credits < 2 && cycle - start < 500) step();
    end
    sending  = 1'b0;
    withhold = 1'b1;
    repeat (3) step();

    @(negedge clk);
    cycle++;
    observe_outputs();
    drive_inputs();

    // Pick a tag that stays busy through the coming edge. A tag whose switch
    // response, error or timeout can go out at that edge is free again when
    // the request is checked, so it is passed over.
    busy_tag = -1;
    for (int t = 0; t < HF_TAGS; t++) begin
      int id;
      id = outstanding[t];
      if (busy_tag < 0 && id >= 0 && !insts[id].err_sent &&
          cycle - insts[id].accept_cycle < min_timeout() - 2 &&
          !(sw_rsp_valid && sw_rsp.tag == HF_TAG_W'(t))) begin
        busy_tag = t;
      end
    end
    req = '0;
    req.tag = HF_TAG_W'(255);
    req.opcode = HF_OP_RD;
    req_valid = 1'b1;
    case (kind)
      FATAL_NO_CREDIT: check(host_credits == 0, "no-credit case holds a credit");
      FATAL_OPCODE: req.opcode = hf_opcode_e'(3 + next_rand() % 5);
      FATAL_WR_MASK: begin
        req.opcode = HF_OP_WR;
        req.mask   = ~(64'h1 << (next_rand() % 64));
      end
      FATAL_PTL_MASK: begin
        req.opcode = HF_OP_WR_PTL;
        req.mask   = '0;
      end
      FATAL_TAG_BUSY: begin
        check(busy_tag >= 0, "no busy tag to reuse");
        req.tag = HF_TAG_W'(busy_tag < 0 ? 0 : busy_tag);
      end
      default: begin
        // Fill the port to its credit limit, the next credit is the error
        req_valid  = 1'b0;
        rsp_credit = 1'b1;
        port_credits++;
        while (port_credits <= CreditMax) begin
          settle_transfers();
          @(negedge clk);
          cycle++;
          observe_outputs();
          drive_inputs();
          rsp_credit = 1'b1;
          port_credits++;
        end
      end
    endcase
    settle_transfers();

    // The port checks a request beat in the next cycle, so its error raises
    // fatal one cycle later than a credit error. The tag table stands still
    // from the first fatal cycle.
    expect_fatal = 1'b1;
    fatal_grace  = 1'b1;
    fatal_from   = cycle + (kind == FATAL_RSP_CREDIT ? 1 : 2);
    fatal_cycle  = fatal_from - 1;
    for (int t = 0; t < HF_TAGS; t++) fatal_probed[t] = 1'b0;

    // Keep the backend going, responses are dropped and still counted back
    pipe_hold = 1'b0;
    withhold  = 1'b0;
    sending   = 1'b1;
    for (int i = 0; i < 400; i++) begin
      step();
      check(sw_open || cycle < fatal_from, "fatal port closed to the switch");
    end
    sending = 1'b0;
  endtask

  // Run a port reset under traffic. The request is held for the given number
  // of cycles by the input or by the register bit, and traffic restarts on
  // the fresh credits once the port has left.
  task automatic directed_port_reset(string what, bit by_register, bit drain_mode_req, int hold,
                                     int pipe_hold_cycles, bit withhold_before);
    int start;
    int credits_after;
    $display("host_port: port reset %s at cycle %0d", what, cycle);
    sending  = 1'b1;
    withhold = withhold_before;
    repeat (400) step();
    withhold = 1'b0;

    // Request the reset, optionally with the pipeline held
    rst_drain_plan = drain_mode_req;
    if (by_register) rst_req_plan = 1'b1;
    else rst_in_plan = 1'b1;
    pipe_hold = pipe_hold_cycles > 0;
    junk_in_reset = 1'b1;
    start = cycle;
    for (int i = 0; i < hold; i++) begin
      step();
      if (i == pipe_hold_cycles) pipe_hold = 1'b0;
      if (i == 2) rst_drain_plan = !drain_mode_req;
    end
    pipe_hold = 1'b0;
    rst_in_plan = 1'b0;
    rst_req_plan = 1'b0;

    // A one-cycle pulse on the input reaches the port a cycle later
    while (!in_reset && cycle - start < hold + 2) step();
    check(in_reset, "port reset never started");
    while (in_reset && cycle - start < 4000) step();
    check(!in_reset, "port never left reset");
    check(done_cycle - start <= 2048, $sformatf("retired in %0d cycles", done_cycle - start));
    $display("host_port: %s retired in %0d cycles, left reset after %0d", what, done_cycle - start,
             leave_cycle - start);
    junk_in_reset = 1'b0;

    // Count the fresh credits, the first one in the cycle the port has left
    sending = 1'b0;
    check(leave_credit, "no fresh credit in the first cycle out of reset");
    credits_after = leave_credit ? 1 : 0;
    for (int i = 0; i < 3 * Depth; i++) begin
      step();
      if (req_credit) credits_after++;
    end
    check(credits_after == Depth, $sformatf("%0d fresh credits after port reset", credits_after));

    // Reuse the old tags at once
    tag_span = 16;
    sending  = 1'b1;
    repeat (1500) step();
    drain(6000);
  endtask

  initial begin
    // Take the seed from +seed and keep the generator off zero
    rng = 64'h1357_9bdf_0246_8ace;
    void'($value$plusargs("seed=%h", rng));
    if (rng == '0) rng = 64'h1357_9bdf_0246_8ace;
    passed = 0;
    failed = 0;
    cycle = 0;
    n_accepted = 0;
    n_responses = 0;
    n_timeouts = 0;
    n_errors = 0;
    n_data = 0;
    n_discards = 0;
    n_stale_pops = 0;
    n_stale_err = 0;
    n_deadline_probes = 0;
    n_stage_discards = 0;
    fatal_from = 0;
    req = '0;
    err = '0;
    sw_rsp = '0;
    bind_tag = '0;
    bind_gen = '0;
    bind_entry = '0;
    chk_tag = '0;
    pipe_ready = 1'b0;
    port_rst = 1'b0;
    rst_req = 1'b0;
    rst_drain = 1'b0;
    pipe_idle = 1'b1;
    prescale = 16'd256;
    ticks = 16'd3;
    withhold = 1'b0;
    pipe_hold = 1'b0;
    trickle = 1'b0;
    sending = 1'b0;
    force_fresh = -1;
    force_stale = -1;
    force_tag = -1;
    force_opcode = -1;
    force_bind_delay = -1;
    force_fresh_delay = -1;
    force_stale_delay = -1;
    n_fatal_backs = 0;
    n_fatal_timeouts = 0;
    n_resets = 0;
    n_junk = 0;
    worst_retire = 0;
    junk_in_reset = 1'b0;
    rst_drain_plan = 1'b0;
    tag_span = 16;
    $display("host_port: start with seed %h", rng);

    // Directed tag reuse after timeouts, stale answers first and last
    apply_reset(5);
    ticks = 16'd2;
    directed_reuse(6, 1, 1'b1, HF_OP_RD);
    directed_reuse(7, 2, 1'b1, HF_OP_WR);
    directed_reuse(8, 1, 1'b0, HF_OP_WR_PTL);
    directed_reuse(9, 2, 1'b0, HF_OP_RD);
    directed_reuse(10, 3, 1'b1, HF_OP_WR_PTL);
    directed_reuse(11, 3, 1'b0, HF_OP_RD);
    directed_reuse(12, 32, 1'b1, HF_OP_RD);
    directed_reuse(13, 32, 1'b0, HF_OP_WR);
    directed_reuse(14, 33, 1'b0, HF_OP_WR_PTL);
    ticks = 16'd3;

    // Timeout responses in the cycle the sweep order gives
    directed_sweep(4);
    directed_long_timeout(65535);

    // Timeouts while the host takes no responses
    directed_withheld(40);
    directed_withheld(200);

    // Random traffic with withheld credits and a reset in mid-traffic
    for (int round = 0; round < 2; round++) begin
      int start;
      window_t windows[$];
      apply_reset(round == 0 ? 4 : 17);
      plan_windows(windows);
      $display("host_port: random traffic round %0d at cycle %0d", round, cycle);
      start   = cycle;
      sending = 1'b1;
      while (cycle - start < RandomCycles / 2) begin
        if ((cycle - start) % WindowCycles == 0) begin
          window_t window;
          window = windows[(cycle-start)/WindowCycles];
          withhold = window.mode == MODE_WITHHOLD;
          pipe_hold = window.mode == MODE_PIPE_HOLD;
          trickle = window.mode == MODE_TRICKLE;
          tag_span = window.span;
        end
        step();
        if (round == 0 && cycle - start == RandomCycles / 4) begin
          $display("host_port: reset in mid-traffic at cycle %0d", cycle);
          apply_reset(0);
          sending = 1'b1;
        end
        if (cycle > CycleLimit) break;
      end
      drain(6000);
      $display("host_port: %0d accepted, %0d data, %0d errors, %0d timeouts, %0d discarded",
               n_accepted, n_data, n_errors, n_timeouts, n_discards);
    end

    // Port resets in both modes, by input and register, pulsed and held
    apply_reset(3);
    tag_span = 64;
    directed_port_reset("pulse of 20 cycles, abort", 1'b0, 1'b0, 20, 0, 1'b0);
    directed_port_reset("register held 600 cycles, drain", 1'b1, 1'b1, 600, 0, 1'b0);
    directed_port_reset("with the pipeline held 150 cycles", 1'b0, 1'b0, 200, 150, 1'b0);
    directed_port_reset("after withheld response credits", 1'b1, 1'b0, 1, 0, 1'b1);
    tag_span = 256;
    directed_port_reset("one cycle, 256 tags", 1'b0, 1'b1, 1, 0, 1'b0);
    $display("host_port: %0d port resets, %0d beats discarded, worst retire %0d cycles", n_resets,
             n_junk, worst_retire);

    // Every protocol error puts the port into the fatal state, and a port
    // reset brings it back
    for (int kind = 0; kind <= FATAL_RSP_CREDIT; kind++) begin
      directed_fatal(fatal_e'(kind));
      directed_port_reset("out of the fatal state", kind % 2 == 1, 1'b0, 5, 0, 1'b0);
    end

    check(n_fatal_backs > 0, "no response came back in the fatal state");
    check(n_resets == 11, $sformatf("%0d port resets run", n_resets));

    // Hazards of the stages at the port inputs
    hazard_reuse(1'b1);
    hazard_reuse(1'b0);
    for (int lead = 0; lead <= 2; lead++) hazard_timeout(lead);
    for (int lead = -1; lead <= 1; lead++) hazard_bind_err(lead);
    hazard_reset_beat(1'b0);
    hazard_reset_beat(1'b1);
    hazard_reset_timeout();

    // Traffic right after the last fatal case is reset away
    apply_reset(3);
    sending = 1'b1;
    repeat (2000) step();
    drain(6000);

    check(
        n_timeouts > 50 && n_errors > 500 && n_data > 2000 && n_discards > 50 &&
          n_stale_pops > 20 && n_stale_err > 5 && n_deadline_probes > 20,
        "traffic mix too thin");
    $display("host_port: %0d accepted, %0d data, %0d errors, %0d timeouts, %0d discarded",
             n_accepted, n_data, n_errors, n_timeouts, n_discards);
    $display("host_port: %0d stale pops, %0d stale errors dropped", n_stale_pops, n_stale_err);
    $display("host_port: %0d requests probed past their deadline", n_deadline_probes);
    $display("host_port: %0d timeouts found unsent in the fatal state", n_fatal_timeouts);
    $display("host_port: %0d staged beats discarded by a port reset", n_stage_discards);
    $display("host_port: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "host_port failed");
    $finish;
  end

  // Stop a hung run after twice the cycle budget
  initial begin
    repeat (2 * CycleLimit) @(posedge clk);
    $display("host_port: %0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "host_port watchdog expired");
  end

endmodule
