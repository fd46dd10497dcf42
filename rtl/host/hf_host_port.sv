// Host port

module hf_host_port
  import hf_pkg::*;
#(
    parameter hf_cfg_t Cfg = HF_CFG_DEFAULT,
    parameter type req_t = hf_host_req_t,
    parameter type rsp_t = hf_host_rsp_t
) (
    input logic clk_i,
    // Reset is both the flop reset and the assertion disable
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Host link
    input  logic req_valid_i,
    input  req_t req_i,
    output logic req_credit_o,
    output logic rsp_valid_o,
    output rsp_t rsp_o,
    input  logic rsp_credit_i,
    output logic fatal_o,
    input  logic port_rst_i,
    output logic port_rst_done_o,

    // Containment state
    output logic port_rst_active_o,
    output logic retire_o,
    output logic drain_o,

    // Settings
    input logic                    enable_i,
    input logic [HF_TIMEOUT_W-1:0] timeout_prescale_i,
    input logic [HF_TIMEOUT_W-1:0] timeout_ticks_i,
    input logic                    port_rst_req_i,
    input logic                    port_rst_drain_i,

    // Request pipeline
    output logic     pipe_valid_o,
    output hf_pipe_t pipe_o,
    input  logic     pipe_ready_i,
    input  logic     pipe_idle_i,

    // Tag lookup for the stale check
    input  logic [HF_TAG_W-1:0] chk_tag_i,
    output logic [HF_GEN_W-1:0] chk_gen_o,
    output logic                chk_busy_o,

    // Entry bound at allocation
    input logic                  bind_valid_i,
    input logic [  HF_TAG_W-1:0] bind_tag_i,
    input logic [  HF_GEN_W-1:0] bind_gen_i,
    input logic [HF_ENTRY_W-1:0] bind_entry_i,

    // Error responses from the allocation stage
    input  logic        err_valid_i,
    input  hf_err_rsp_t err_i,
    output logic        err_ready_o,

    // Response switch
    output logic        sw_open_o,
    input  logic        sw_match_i,
    input  logic        sw_rsp_valid_i,
    // The host field only routes the response to this port
    /* verilator lint_off UNUSEDSIGNAL */
    input  hf_int_rsp_t sw_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Switch response back at the port, delivered or dropped
    output logic rsp_back_o
);

  localparam int unsigned IngressCntW = $clog2(Cfg.IngressDepth + 1);
  localparam int unsigned RspCntW = $clog2(Cfg.RspCreditMax + 1);
  localparam int unsigned LocalCntW = $clog2(Cfg.ErrRspDepth + 1);
  localparam int unsigned TimeoutCntW = HF_TAG_W + 1;
  localparam logic [HF_TIMEOUT_W-1:0] TimeoutTicksMax = HF_TIMEOUT_W'((1 << HF_TIMEOUT_W) - HF_TAGS);

  typedef struct packed {
    hf_opcode_e                opcode;
    logic [HF_TAG_W-1:0]       tag;
    logic [HF_GEN_W-1:0]       gen;
    logic [HF_HOST_LINE_W-1:0] addr;
    logic [HF_MASK_W-1:0]      mask;
    logic                      poison;
    logic [HF_DATA_W-1:0]      data;
  } ingress_t;

  typedef struct packed {
    hf_rsp_kind_e        kind;
    logic [HF_TAG_W-1:0] tag;
    hf_status_e          status;
  } local_rsp_t;

  // Containment
  logic                           rst_request;
  logic                           rst_enter;
  logic                           rst_active_q;
  logic                           rst_active_d;
  logic                           fatal_d;
  logic                           fatal_q;
  logic                           retire_q;
  logic                           retire_d;
  logic                           quiet;
  logic                           proto_err;
  logic                           port_idle;

  // Request stage
  logic                           req_arrive;
  logic                           req_valid_q;
  req_t                           req_q;
  logic                           req_no_credit_q;

  // Request acceptance
  logic                           req_seen;
  logic                           req_no_credit;
  logic                           req_bad_opcode;
  logic                           req_bad_mask;
  logic                           req_table_busy;
  logic                           req_tag_answered;
  logic                           req_tag_busy;
  logic        [    HF_GEN_W-1:0] req_gen;
  logic                           req_error;
  logic                           acc_fire;

  // Ingress queue and credits
  ingress_t                       ingress_in;
  ingress_t                       ingress_head;
  logic                           ingress_full;
  logic                           ingress_empty;
  logic        [ IngressCntW-1:0] ingress_count;
  logic                           pipe_pop;
  logic        [ IngressCntW-1:0] credit_owed_q;
  logic        [ IngressCntW-1:0] credit_owed_d;
  logic        [ IngressCntW-1:0] host_credit_q;
  logic        [ IngressCntW-1:0] host_credit_d;
  logic                           credit_q;
  logic                           credit_d;

  // Bind stage
  logic                           bind_valid_q;
  logic        [    HF_TAG_W-1:0] bind_tag_q;
  logic        [    HF_GEN_W-1:0] bind_gen_q;
  logic        [  HF_ENTRY_W-1:0] bind_entry_q;
  logic                           bind_ok;

  // Error stage
  logic                           err_valid_q;
  hf_err_rsp_t                    err_q;
  logic                           err_leave;
  logic                           err_ok;
  logic                           err_write;
  logic                           err_push;

  // Switch response stage
  logic                           sw_valid_q;
  // The host field only routes the response to this port
  /* verilator lint_off UNUSEDSIGNAL */
  hf_int_rsp_t                    sw_rsp_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           sw_ok;
  logic                           sw_timed_out;
  logic                           sw_deliver;

  // Timeout sweep
  logic        [HF_TIMEOUT_W-1:0] prescale_count_q;
  logic        [HF_TIMEOUT_W-1:0] now_q;
  logic                           tick;
  logic                           stamp_write;
  logic        [    HF_TAG_W-1:0] sweep_ptr_q;
  logic        [    HF_TAG_W-1:0] sweep_tag_q;
  logic                           sweep_valid_q;
  logic                           sweep_skip_q;
  logic                           sweep_busy;
  logic        [HF_TIMEOUT_W-1:0] sweep_stamp;
  logic        [HF_TIMEOUT_W-1:0] sweep_age;
  logic        [HF_TIMEOUT_W-1:0] timeout_limit;
  logic                           sweep_due;
  logic                           timeout_push;

  // Timed-out tags waiting for their response
  logic        [ TimeoutCntW-1:0] timeout_count_q;
  logic        [ TimeoutCntW-1:0] timeout_count_d;
  logic                           timeout_pick_valid;
  logic        [    HF_TAG_W-1:0] timeout_pick_tag;
  logic                           timeout_write;
  logic                           timeout_load;
  logic                           timeout_head_valid_q;
  logic        [    HF_TAG_W-1:0] timeout_head_tag_q;
  logic                           timeout_send;
  logic                           timeout_pop;

  // Local responses
  local_rsp_t                     local_in;
  local_rsp_t                     local_head;
  logic                           local_push;
  logic                           local_pop;
  logic                           local_full;
  logic                           local_empty;
  logic        [   LocalCntW-1:0] local_count;
  logic        [   LocalCntW-1:0] local_count_d;
  logic                           rsp_gap;
  logic                           err_send;
  logic                           local_send;

  // Response credits
  logic        [     RspCntW-1:0] rsp_credit_q;
  logic        [     RspCntW-1:0] rsp_credit_d;
  logic                           rsp_credit_in;
  logic        [     RspCntW-1:0] commit_q;
  logic        [     RspCntW-1:0] commit_d;
  logic        [       RspCntW:0] uncommitted_q;
  logic        [     RspCntW+1:0] uncommitted_next;
  logic                           rsp_credit_overflow;
  logic                           sw_open_q;
  logic                           sw_open_d;

  // Response register
  logic                           rsp_valid_q;
  logic                           rsp_valid_d;
  rsp_t                           rsp_q;
  rsp_t                           rsp_d;
  logic                           rsp_back_q;

  // Run the containment state
  hf_host_contain #(
      .Cfg(Cfg)
  ) u_contain (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .port_rst_i      (port_rst_i),
      .port_rst_req_i  (port_rst_req_i),
      .port_rst_drain_i(port_rst_drain_i),
      .proto_err_i     (proto_err),
      .take_i          (bind_valid_i),
      .rsp_back_i      (rsp_back_q),
      .idle_i          (port_idle),
      .request_o       (rst_request),
      .enter_o         (rst_enter),
      .fatal_o         (fatal_q),
      .fatal_d_o       (fatal_d),
      .active_o        (rst_active_q),
      .active_d_o      (rst_active_d),
      .retire_o        (retire_q),
      .drain_o         (drain_o),
      .done_o          (port_rst_done_o)
  );

  // Requests and responses stop in the cycle a reset is requested, a cycle
  // before the state changes, so that no old work slips out in between.
  assign retire_d = fatal_d || rst_active_d;
  assign quiet = retire_q || rst_request;
  assign proto_err = req_error || rsp_credit_overflow;
  assign port_idle = pipe_idle_i && ingress_empty && commit_q == '0;

  assign port_rst_active_o = rst_active_q;
  assign retire_o = retire_q;

  // Stage the request beat with its credit check. The staged beat still
  // holds its credit in host_credit_q, so a beat behind it needs one more.
  assign req_arrive = req_valid_i && !quiet;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q     <= 1'b0;
      req_no_credit_q <= 1'b0;
    end else begin
      req_valid_q     <= req_arrive;
      req_no_credit_q <= host_credit_q <= IngressCntW'(req_valid_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_arrive) begin
      req_q <= req_i;
    end
  end

  // Check the staged request. Its tag is freed by a response one cycle before
  // the lookup sees it, so a response of the tag leaving now means the beat
  // came while the tag was still outstanding.
  assign req_seen = req_valid_q && !quiet;
  assign req_no_credit = req_no_credit_q;
  assign req_bad_opcode = !(req_q.opcode == HF_OP_RD || req_q.opcode == HF_OP_WR ||
                            req_q.opcode == HF_OP_WR_PTL);
  assign req_bad_mask = (req_q.opcode == HF_OP_WR && req_q.mask != '1) ||
                        (req_q.opcode == HF_OP_WR_PTL && req_q.mask == '0);
  assign req_tag_answered = rsp_valid_o && rsp_o.tag == req_q.tag;
  assign req_tag_busy = req_table_busy || req_tag_answered;
  assign req_error = req_seen && (req_no_credit || req_bad_opcode || req_bad_mask || req_tag_busy);
  assign acc_fire = req_seen && !req_error;

  // Queue the accepted request with its generation
  always_comb begin
    ingress_in        = '0;
    ingress_in.opcode = req_q.opcode;
    ingress_in.tag    = req_q.tag;
    ingress_in.gen    = req_gen;
    ingress_in.addr   = req_q.addr;
    ingress_in.mask   = req_q.mask;
    ingress_in.poison = req_q.poison;
    ingress_in.data   = req_q.data;
  end

  hf_ingress_fifo #(
      .T    (ingress_t),
      .Depth(Cfg.IngressDepth)
  ) u_ingress (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (acc_fire),
      .push_data_i(ingress_in),
      .full_o     (ingress_full),
      .pop_i      (pipe_pop),
      .pop_data_o (ingress_head),
      .empty_o    (ingress_empty),
      .count_o    (ingress_count)
  );

  assign pipe_valid_o = !ingress_empty;
  assign pipe_pop = pipe_valid_o && pipe_ready_i;

  always_comb begin
    pipe_o        = '0;
    pipe_o.opcode = ingress_head.opcode;
    pipe_o.tag    = ingress_head.tag;
    pipe_o.gen    = ingress_head.gen;
    pipe_o.addr   = ingress_head.addr;
    pipe_o.mask   = ingress_head.mask;
    pipe_o.poison = ingress_head.poison;
    pipe_o.data   = ingress_head.data;
  end

  // Return one request credit per cycle for every freed ingress slot
  assign credit_d = enable_i && !retire_d && credit_owed_q != '0;

  // Take back the credits the host held when a reset starts
  always_comb begin
    credit_owed_d = credit_owed_q - IngressCntW'(credit_d) + IngressCntW'(pipe_pop);
    host_credit_d = host_credit_q + IngressCntW'(credit_q) - IngressCntW'(acc_fire);
    if (rst_enter) begin
      credit_owed_d = credit_owed_d + host_credit_d;
      host_credit_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_owed_q <= IngressCntW'(Cfg.IngressDepth);
      host_credit_q <= '0;
      credit_q      <= 1'b0;
    end else begin
      credit_owed_q <= credit_owed_d;
      host_credit_q <= host_credit_d;
      credit_q      <= credit_d;
    end
  end

  assign req_credit_o = credit_q;

  // Keep the tag table
  hf_host_tags u_tags (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .clear_i             (rst_enter),
      .req_tag_i           (req_q.tag),
      .req_opcode_i        (req_q.opcode),
      .req_busy_o          (req_table_busy),
      .req_gen_o           (req_gen),
      .accept_i            (acc_fire),
      .chk_tag_i           (chk_tag_i),
      .chk_gen_o           (chk_gen_o),
      .chk_busy_o          (chk_busy_o),
      .bind_valid_i        (bind_valid_q),
      .bind_tag_i          (bind_tag_q),
      .bind_gen_i          (bind_gen_q),
      .bind_entry_i        (bind_entry_q),
      .bind_ok_o           (bind_ok),
      .err_tag_i           (err_q.tag),
      .err_gen_i           (err_q.gen),
      .err_ok_o            (err_ok),
      .err_write_o         (err_write),
      .err_push_i          (err_push),
      .sw_tag_i            (sw_rsp_q.tag),
      .sw_gen_i            (sw_rsp_q.gen),
      .sw_entry_i          (sw_rsp_q.entry),
      .sw_ok_o             (sw_ok),
      .sw_deliver_i        (sw_deliver),
      .sweep_tag_i         (sweep_tag_q),
      .sweep_busy_o        (sweep_busy),
      .timeout_push_i      (timeout_push),
      .timeout_pick_valid_o(timeout_pick_valid),
      .timeout_pick_tag_o  (timeout_pick_tag),
      .timeout_load_i      (timeout_load),
      .local_pop_i         (local_pop),
      .local_tag_i         (local_head.tag),
      .timeout_pop_i       (timeout_pop),
      .timeout_tag_i       (timeout_head_tag_q),
      .timeout_write_o     (timeout_write)
  );

  // Stage the bind. Requests are counted at the input, because the pipeline
  // shows idle from the cycle after the bind.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bind_valid_q <= 1'b0;
    end else begin
      bind_valid_q <= bind_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (bind_valid_i) begin
      bind_tag_q   <= bind_tag_i;
      bind_gen_q   <= bind_gen_i;
      bind_entry_q <= bind_entry_i;
    end
  end

  // Stage one error response. It leaves when the local queue has room or the
  // port retires, whether it is pushed or dropped as stale.
  assign err_leave   = err_valid_q && (!local_full || retire_q);
  assign err_ready_o = !err_valid_q || !local_full || retire_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
    end else begin
      err_valid_q <= (err_valid_i && err_ready_o) || (err_valid_q && !err_leave);
    end
  end

  always_ff @(posedge clk_i) begin
    if (err_valid_i && err_ready_o) begin
      err_q <= err_i;
    end
  end

  // A bind or a timeout of the tag in the same cycle wins, and the error is
  // dropped as stale
  assign err_push = err_leave && !quiet && err_ok &&
                    !(bind_ok && bind_tag_q == err_q.tag) &&
                    !(timeout_push && sweep_tag_q == err_q.tag);

  // Stage the switch response. The table looks up and frees a tag on the same
  // port, so the staged response is looked up in the cycle it is delivered.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sw_valid_q <= 1'b0;
    end else begin
      sw_valid_q <= sw_rsp_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sw_rsp_valid_i) begin
      sw_rsp_q <= sw_rsp_i;
    end
  end

  // Deliver a matching switch response. A timeout of its tag in the same
  // cycle wins, which keeps the switch lookup out of the timeout push.
  assign sw_timed_out = sweep_due && sweep_tag_q == sw_rsp_q.tag;
  assign sw_deliver = sw_valid_q && !quiet && sw_ok && !sw_timed_out;

  // Count prescaled ticks
  assign tick = {1'b0, prescale_count_q} + 1'b1 >= {1'b0, timeout_prescale_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prescale_count_q <= '0;
      now_q            <= '0;
    end else if (tick) begin
      prescale_count_q <= '0;
      now_q            <= now_q + 1'b1;
    end else begin
      prescale_count_q <= prescale_count_q + 1'b1;
    end
  end

  // Stamp the tag with the tick count when the beat arrives. A beat that is
  // not accepted sends the port into the fatal state or meets a port reset,
  // and no visit judges the tag with that stamp before then.
  assign stamp_write = req_arrive;

  hf_ram_1r1w #(
      .Depth(HF_TAGS),
      .Width(HF_TIMEOUT_W)
  ) u_stamp (
      .clk_i  (clk_i),
      .we_i   (stamp_write),
      .waddr_i(req_i.tag),
      .wdata_i(now_q),
      .wmask_i('1),
      .re_i   (1'b1),
      .raddr_i(sweep_ptr_q),
      .rdata_o(sweep_stamp)
  );

  // Sweep one tag per cycle. A stamp written in the cycle of its read comes
  // back stale, so that visit is skipped. A due tag times out whatever waits
  // for the output, its staged switch response included.
  // Cap the limit HF_TAGS ticks below the wrap of the age. A tag is visited
  // once in HF_TAGS cycles and ages at most one tick a cycle, so a larger
  // limit could wrap past between two visits and never time out.
  assign timeout_limit = timeout_ticks_i > TimeoutTicksMax ? TimeoutTicksMax : timeout_ticks_i;
  assign sweep_age = now_q - sweep_stamp;
  assign sweep_due = sweep_valid_q && !sweep_skip_q && !quiet && timeout_limit != '0 &&
                     sweep_busy && sweep_age >= timeout_limit;
  assign timeout_push = sweep_due;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_ptr_q   <= '0;
      sweep_tag_q   <= '0;
      sweep_valid_q <= 1'b0;
      sweep_skip_q  <= 1'b0;
    end else begin
      sweep_ptr_q   <= sweep_ptr_q + 1'b1;
      sweep_tag_q   <= sweep_ptr_q;
      sweep_valid_q <= 1'b1;
      sweep_skip_q  <= stamp_write && req_i.tag == sweep_ptr_q;
    end
  end

  // Stage the lowest waiting timed-out tag for the output
  assign timeout_load = timeout_pick_valid && (!timeout_head_valid_q || timeout_pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timeout_head_valid_q <= 1'b0;
      timeout_count_q      <= '0;
    end else if (rst_enter) begin
      timeout_head_valid_q <= 1'b0;
      timeout_count_q      <= '0;
    end else begin
      timeout_head_valid_q <= timeout_load || (timeout_head_valid_q && !timeout_pop);
      timeout_count_q      <= timeout_count_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (timeout_load) begin
      timeout_head_tag_q <= timeout_pick_tag;
    end
  end

  assign timeout_count_d = timeout_count_q + TimeoutCntW'(timeout_push) - TimeoutCntW'(timeout_pop);

  // Queue error responses
  assign local_push = err_push;

  always_comb begin
    local_in        = '0;
    local_in.kind   = err_write ? HF_RSP_CPL : HF_RSP_DATA;
    local_in.tag    = err_q.tag;
    local_in.status = err_q.status;
  end

  hf_fifo #(
      .T    (local_rsp_t),
      .Depth(Cfg.ErrRspDepth)
  ) u_local (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (rst_enter),
      .push_i     (local_push),
      .push_data_i(local_in),
      .full_o     (local_full),
      .pop_i      (local_pop),
      .pop_data_o (local_head),
      .empty_o    (local_empty),
      .count_o    (local_count)
  );

  // Send a local response in a cycle without a switch response, errors
  // ahead of timeouts. The port is closed to the switch from the cycle after
  // an error push or a timeout, so no match can take the credit that the
  // local response uses. A retiring port discards local responses.
  assign uncommitted_q = {1'b0, rsp_credit_q} - {1'b0, commit_q};
  assign rsp_gap = !quiet && !sw_valid_q && uncommitted_q != '0;
  assign err_send = !local_empty && rsp_gap;
  assign timeout_send = timeout_head_valid_q && local_empty && rsp_gap;
  assign local_send = err_send || timeout_send;
  assign local_pop = err_send || (!local_empty && retire_q);
  assign timeout_pop = timeout_send || (timeout_head_valid_q && retire_q);
  assign local_count_d = local_count + LocalCntW'(local_push) - LocalCntW'(local_pop);

  // Track response credits and the credits committed to switch matches. A
  // match stays committed until its response leaves the stage. A reset drops
  // the credits the host gave, and those given while it runs.
  assign rsp_credit_overflow = rsp_credit_i && !quiet && rsp_credit_q == RspCntW'(Cfg.RspCreditMax);
  assign rsp_credit_in = rsp_credit_i && !quiet && !fatal_d;
  assign rsp_credit_d = rst_enter ? '0 :
                        rsp_credit_q + RspCntW'(rsp_credit_in) -
                        RspCntW'(sw_deliver) - RspCntW'(local_send);
  assign commit_d = commit_q + RspCntW'(sw_match_i) - RspCntW'(sw_valid_q);

  // Open to the switch while an uncommitted credit is left and no local
  // response waits. A discarded switch response frees its credit one cycle
  // late here, which only delays the next match.
  assign uncommitted_next = {1'b0, uncommitted_q} + (RspCntW + 2)'(rsp_credit_in) -
                            (RspCntW + 2)'(sw_match_i) - (RspCntW + 2)'(local_send);
  assign sw_open_d = retire_d ||
                     (uncommitted_next != '0 && local_count_d == '0 && timeout_count_d == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_credit_q <= '0;
      commit_q     <= '0;
      sw_open_q    <= 1'b0;
    end else begin
      rsp_credit_q <= rsp_credit_d;
      commit_q     <= commit_d;
      sw_open_q    <= sw_open_d;
    end
  end

  assign sw_open_o = sw_open_q;

  assign fatal_o   = fatal_q;

  // Select the response of this cycle. A staged switch response keeps local
  // responses out, so its payload is chosen by the stage alone.
  always_comb begin
    rsp_valid_d = sw_deliver || local_send;
    rsp_d       = '0;
    if (sw_valid_q) begin
      rsp_d.kind   = sw_rsp_q.kind;
      rsp_d.tag    = sw_rsp_q.tag;
      rsp_d.status = sw_rsp_q.status;
      rsp_d.poison = sw_rsp_q.poison;
      rsp_d.data   = (sw_rsp_q.kind == HF_RSP_DATA) ? sw_rsp_q.data : '0;
    end else if (err_send) begin
      rsp_d.kind   = local_head.kind;
      rsp_d.tag    = local_head.tag;
      rsp_d.status = local_head.status;
    end else begin
      rsp_d.kind   = timeout_write ? HF_RSP_CPL : HF_RSP_DATA;
      rsp_d.tag    = timeout_head_tag_q;
      rsp_d.status = HF_ST_TIMEOUT;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      rsp_back_q  <= 1'b0;
    end else begin
      rsp_valid_q <= rsp_valid_d;
      rsp_back_q  <= sw_rsp_valid_i;
    end
  end

  // Load the payload of a staged switch response before its lookup is done.
  // The register is read only while rsp_valid_o is high.
  always_ff @(posedge clk_i) begin
    if (sw_valid_q || local_send) begin
      rsp_q <= rsp_d;
    end
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_o = rsp_q;
  assign rsp_back_o = rsp_back_q;

`ifndef SYNTHESIS
  // Credits in flight always add up to the ingress depth
  a_credit_sum :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(credit_owed_q) + 32'(host_credit_q) + 32'(ingress_count) + 32'(credit_q) ==
      Cfg.IngressDepth);
  a_ingress_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) acc_fire |-> !ingress_full);
  a_credit_retire :
  assert property (@(posedge clk_i) disable iff (!rst_ni) retire_q |-> !req_credit_o);
  a_accept_running :
  assert property (@(posedge clk_i) disable iff (!rst_ni) acc_fire |-> !retire_q && !rst_request);

  // Request stage. A clean staged beat still holds its credit, and a beat
  // whose tag is answered in the cycle of its check came one cycle too early.
  a_stage_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_q && !req_no_credit_q |-> host_credit_q != '0);
  a_stage_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_q && quiet |-> !acc_fire && !req_error);
  a_stage_reset :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rst_active_q |-> !req_valid_q);
  a_stage_answered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_seen && req_tag_answered |-> req_error);
  a_stage_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      acc_fire |-> !u_tags.tag_busy_q[req_q.tag] && !(rsp_valid_o && rsp_o.tag == req_q.tag));

  // Response credits and switch commitments
  a_match_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sw_match_i |-> sw_open_o);
  a_commit_covered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !retire_q |-> commit_q <= rsp_credit_q);
  a_credit_max :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(rsp_credit_q) <= Cfg.RspCreditMax);
  a_rsp_committed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(commit_q) >= 32'(sw_rsp_valid_i) + 32'(sw_valid_q));
  a_local_closed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !local_empty && !retire_q |-> !sw_open_q);
  a_timeout_closed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      timeout_count_q != '0 && !retire_q |-> !sw_open_q);
  a_one_response :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {sw_deliver, err_send, timeout_send}
  ));
  a_rsp_has_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_d |-> rsp_credit_q != '0);
  a_no_rsp_retire :
  assert property (@(posedge clk_i) disable iff (!rst_ni) quiet |-> !rsp_valid_d);
  a_no_rsp_reset :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rst_active_q |-> !rsp_valid_o);
  a_retire_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni) retire_q |-> sw_open_o);
  a_local_no_switch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) local_send |-> !sw_valid_q);

  // Mark the tags that a timeout, an error push, a delivery or a clear changed
  // in the cycle before, and the tag bound then. Each staged input is looked
  // up in the cycle it is applied, so such a change has already made it stale.
  logic [HF_TAGS-1:0] touched_q;
  logic [HF_TAGS-1:0] bound_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      touched_q    <= '0;
      bound_last_q <= '0;
    end else begin
      touched_q <= rst_enter ? '1 : (timeout_push ? HF_TAGS'(1) << sweep_tag_q : '0) |
                   (err_push ? HF_TAGS'(1) << err_q.tag : '0) |
                   (sw_deliver ? HF_TAGS'(1) << sw_rsp_q.tag : '0);
      bound_last_q <= bind_ok ? HF_TAGS'(1) << bind_tag_q : '0;
    end
  end

  a_bind_fresh :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bind_ok |-> !touched_q[bind_tag_q]);
  a_err_fresh :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      err_push |-> !touched_q[err_q.tag] && !bound_last_q[err_q.tag]);
  a_sw_fresh :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sw_deliver |-> !touched_q[sw_rsp_q.tag]);
  a_sw_timeout_wins :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sw_deliver |-> !(timeout_push && sweep_tag_q == sw_rsp_q.tag));
  a_err_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      err_valid_q && !err_leave |=> err_valid_q && err_q == $past(
      err_q
  ));

  // A response cannot arrive in the cycle of its own bind, which its lookup
  // would not yet see
  a_bind_before_rsp :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(bind_valid_i && sw_rsp_valid_i && bind_tag_i == sw_rsp_i.tag &&
        bind_gen_i == sw_rsp_i.gen && bind_entry_i == sw_rsp_i.entry));

  // Count the timed-out tags handed to the table and not yet loaded. The
  // table checks that its wait set moves by the same steps.
  logic [TimeoutCntW-1:0] timeout_waiting_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timeout_waiting_q <= '0;
    end else if (rst_enter) begin
      timeout_waiting_q <= '0;
    end else begin
      timeout_waiting_q <= timeout_waiting_q + TimeoutCntW'(timeout_push) -
                           TimeoutCntW'(timeout_load);
    end
  end

  // Timed-out tags
  a_timeout_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(timeout_count_q) == 32'(timeout_waiting_q) + 32'(timeout_head_valid_q));
  a_timeout_no_deliver :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sw_deliver |-> !(timeout_head_valid_q && timeout_head_tag_q == sw_rsp_q.tag));
  a_timeout_not_queued :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      err_push |-> !(timeout_push && sweep_tag_q == err_q.tag));

  // Count exactly the switch responses back at the port
  a_back_follows :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sw_rsp_valid_i |=> rsp_back_o);
  a_back_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !sw_rsp_valid_i |=> !rsp_back_o);

  // Port reset starts from empty local queues. The table checks that it
  // frees every tag, and no request is accepted until the reset ends.
  a_reset_local_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rst_active_q |-> local_empty && timeout_count_q == '0 && rsp_credit_q == '0);
  a_reset_no_host_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rst_active_q |-> host_credit_q == '0);
  a_reset_no_local :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rst_active_q |-> !err_push && !bind_ok);
  a_drain_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drain_o |-> rst_active_q);

  // Follow the tags that the host holds outstanding, and whether each is a
  // write, as the host sees them. The host drops them all when it sees a port
  // reset request.
  logic [HF_TAGS-1:0] host_open_q;
  logic [HF_TAGS-1:0] host_write_q;
  logic [HF_TAGS-1:0] accept_tag;
  logic [HF_TAGS-1:0] rsp_tag;

  assign accept_tag = acc_fire ? HF_TAGS'(1) << req_q.tag : '0;
  assign rsp_tag = rsp_valid_o ? HF_TAGS'(1) << rsp_o.tag : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_open_q <= '0;
    end else begin
      host_open_q <= accept_tag | (rst_request ? '0 : host_open_q & ~rsp_tag);
    end
  end

  always_ff @(posedge clk_i) begin
    if (acc_fire) begin
      host_write_q[req_q.tag] <= req_q.opcode != HF_OP_RD;
    end
  end

  // Answer each accepted tag once, and keep it in the table until then. The
  // busy flags are read by hierarchical name, because this check needs all of
  // them and the table gives them to no port.
  a_rsp_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_o |-> host_open_q[rsp_o.tag]);
  a_open_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !retire_q |-> (host_open_q & ~rsp_tag & ~u_tags.tag_busy_q) == '0);

  // Answer with the kind of the request
  a_timeout_head_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      timeout_head_valid_q |-> timeout_write == host_write_q[timeout_head_tag_q]);
  a_deliver_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sw_deliver |-> (sw_rsp_q.kind == HF_RSP_CPL) == host_write_q[sw_rsp_q.tag]);

  // Count the cycles of a port reset in which nothing of the port is left
  // outside it and nothing new arrives. A staged switch response is still
  // counted in commit_q, and binds are counted at the input.
  localparam int unsigned DoneLag = Cfg.IngressDepth + 1;
  localparam int unsigned SettledW = $clog2(DoneLag + 1);
  logic                settled;
  logic [SettledW-1:0] settled_cycles_q;

  assign settled = rst_active_q && 32'(u_contain.waiting_q) == 32'(rsp_back_q) &&
                   commit_q == '0 && !bind_valid_i && !sw_match_i && !sw_rsp_valid_i &&
                   pipe_idle_i && pipe_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settled_cycles_q <= '0;
    end else if (!settled) begin
      settled_cycles_q <= '0;
    end else if (32'(settled_cycles_q) < DoneLag) begin
      settled_cycles_q <= settled_cycles_q + 1'b1;
    end
  end

  a_reset_done_lag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(settled_cycles_q) == DoneLag |-> port_rst_done_o);

  a_ctrl_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {
        req_valid_i,
        rsp_credit_i,
        sw_match_i,
        sw_rsp_valid_i,
        bind_valid_i,
        err_valid_i,
        pipe_ready_i,
        pipe_idle_i,
        port_rst_i,
        port_rst_req_i,
        enable_i
      }
  ));
`endif

endmodule
