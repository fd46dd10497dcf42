// Error manager

module hf_err_mgr
  import hf_pkg::*;
#(
    parameter hf_cfg_t Cfg = HF_CFG_DEFAULT,
    parameter int unsigned NumEvSrc = 2
) (
    input logic clk_i,
    // Reset is both the flop reset and the assertion disable
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Only the error manager's settings are used
    /* verilator lint_off UNUSEDSIGNAL */
    input hf_rt_cfg_t rt_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Correction records, write errors, firewall violations and other units' events
    input logic         [Cfg.NumSubch-1:0]                rec_valid_i,
    input hf_corr_rec_t [Cfg.NumSubch-1:0]                rec_i,
    input logic         [Cfg.NumSubch-1:0]                wr_err_valid_i,
    input logic         [Cfg.NumSubch-1:0][HF_HOST_W-1:0] wr_err_host_i,
    input logic         [Cfg.NumHosts-1:0]                viol_valid_i,
    input hf_viol_t     [Cfg.NumHosts-1:0]                viol_i,
    input logic         [    NumEvSrc-1:0]                ev_valid_i,
    input hf_event_t    [    NumEvSrc-1:0]                ev_i,

    // Failed-device table
    output logic [Cfg.NumSubch-1:0][HF_RANKS-1:0]               failed_o,
    output logic [Cfg.NumSubch-1:0][HF_RANKS-1:0][HF_DEV_W-1:0] failed_dev_o,

    // Sparing start
    output logic          spare_valid_o,
    output hf_spare_req_t spare_o,
    input  logic          spare_ready_i,

    // Event queue
    input  logic            evq_pop_i,
    output logic            evq_valid_o,
    output hf_event_t       evq_head_o,
    output logic            evq_overflow_o,
    output logic      [6:0] evq_count_o,

    output logic [8:0] poison_count_o,
    output logic       poison_full_o,

    // Indirect reads
    input  logic        stat_rd_i,
    input  logic [ 1:0] stat_sel_i,
    input  logic [ 8:0] stat_idx_i,
    output logic [31:0] stat_data_o,

    // Interrupt
    output logic                     msi_valid_o,
    output logic [HF_MSI_DATA_W-1:0] msi_data_o,
    input  logic                     msi_ready_i
);

  localparam int unsigned NumSubch = Cfg.NumSubch;
  localparam int unsigned NumHosts = Cfg.NumHosts;
  localparam int unsigned NumSrc = 2 * NumSubch + NumHosts + NumEvSrc;
  localparam int unsigned WrErrBase = NumSubch;
  localparam int unsigned ViolBase = 2 * NumSubch;
  localparam int unsigned EvBase = 2 * NumSubch + NumHosts;
  localparam int unsigned RecDepth = 4;
  localparam int unsigned PulseDepth = 2;
  localparam int unsigned Devices = NumSubch * HF_RANKS * HF_DEVICES;
  localparam int unsigned AddrW = $clog2(Devices);
  localparam int unsigned PoisonCountW = $clog2(Cfg.PoisonDepth + 1);
  localparam int unsigned EvqCountW = $clog2(Cfg.EventDepth + 1);
  localparam logic [HF_DEV_W-1:0] NoDevice = '1;

  // Work item taken from one source
  typedef struct packed {
    hf_event_t                               event_rec;
    logic                                    from_rec;
    logic                                    uncorr;
    logic                                    poison;
    logic                                    failed_only;
    logic                                    no_event;
    logic [HF_DEVICES-1:0][HF_DEV_CNT_W-1:0] dev_count;
  } item_t;

  // Input queues
  logic [NumSrc-1:0] src_valid;
  logic [NumSrc-1:0] src_full;
  logic [NumSrc-1:0] src_empty;
  logic [NumSrc-1:0] src_pop;
  hf_event_e [NumSrc-1:0] src_kind;
  item_t [NumSrc-1:0] src_item;
  logic [NumSrc-1:0] loss_q;
  hf_event_e [NumSrc-1:0] loss_kind_q;

  hf_corr_rec_t [NumSubch-1:0] rec_head;
  logic [NumSubch-1:0][HF_HOST_W-1:0] wr_err_head;
  hf_viol_t [NumHosts-1:0] viol_head;
  hf_event_t [NumEvSrc-1:0] ev_head;

  // Arbitration
  logic [NumSrc-1:0] arb_gnt;
  logic arb_valid;
  logic arb_take;
  item_t arb_item;

  // Dispatch
  logic cur_valid_q;
  // The poison flag is used when the item is taken
  /* verilator lint_off UNUSEDSIGNAL */
  item_t cur_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic ev_pending_q;
  logic poison_pending_q;
  logic full_pending_q;
  logic [HF_DEVICES-1:0] dev_left_q;
  logic [HF_DEVICES-1:0] dev_left_d;
  logic ev_port_free;
  logic push_rec_ev;
  logic push_full_ev;
  logic upd_allowed;
  logic upd_want;
  logic upd_ready;
  logic upd_go;
  logic dev_next_valid;
  logic [HF_DEV_W-1:0] dev_next;
  logic [HF_DEVICES-1:0] dev_next_onehot;
  logic [AddrW-1:0] rank_base;
  logic poison_fill;
  logic cur_done;
  hf_event_t rec_event;
  hf_event_t full_event;

  // Units
  logic mark_busy;
  logic mark_valid;
  hf_event_t mark_event;
  logic idle;
  logic evq_push;
  hf_event_t evq_push_event;
  logic [EvqCountW-1:0] evq_count;
  logic [PoisonCountW-1:0] poison_count;
  logic [31:0] count_stat_data;
  logic [31:0] poison_stat_data;

  function automatic logic [HF_MAX_HOSTS-1:0] host_onehot(logic [HF_HOST_W-1:0] host);
    return HF_MAX_HOSTS'(1) << host;
  endfunction

  // Device with the most corrected symbols, the lower one on a tie
  function automatic logic [HF_DEV_W-1:0] top_device(
      logic [HF_DEVICES-1:0][HF_DEV_CNT_W-1:0] count);
    logic [15:0][HF_DEV_CNT_W-1:0] value;
    logic [15:0][HF_DEV_W-1:0] index;
    for (int unsigned i = 0; i < 16; i++) begin
      value[i] = (i < HF_DEVICES) ? count[i] : '0;
      index[i] = HF_DEV_W'(i);
    end
    for (int unsigned span = 1; span < 16; span = span * 2) begin
      for (int unsigned i = 0; i + span < 16; i = i + 2 * span) begin
        if (value[i+span] > value[i]) begin
          value[i] = value[i+span];
          index[i] = index[i+span];
        end
      end
    end
    return (value[0] == '0) ? NoDevice : index[0];
  endfunction

  // The input queues' counts are not needed
  /* verilator lint_off PINCONNECTEMPTY */

  // Correction records
  for (genvar s = 0; s < NumSubch; s++) begin : gen_rec
    logic [HF_SUBCH_W-1:0] subch;
    logic rec_keep;
    assign subch = HF_SUBCH_W'(s);

    // Keep a demand scrub's record only for its poison entry
    // Its host read has already been counted and logged, so a corrected re-read carries
    // nothing new. It raises no event, so a loss at a full queue is not counted either.
    assign rec_keep = !rec_i[s].demand || rec_i[s].uncorr || rec_i[s].axi_err;
    assign src_valid[s] = rec_valid_i[s] && !rec_i[s].demand;
    assign src_kind[s] = rec_i[s].axi_err ? HF_EV_RD_ERR :
                         rec_i[s].uncorr ? HF_EV_UNCORR : HF_EV_CORRECTED;

    hf_fifo #(
        .T    (hf_corr_rec_t),
        .Depth(RecDepth)
    ) u_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .push_i     (rec_valid_i[s] && rec_keep && !src_full[s]),
        .push_data_i(rec_i[s]),
        .full_o     (src_full[s]),
        .pop_i      (src_pop[s]),
        .pop_data_o (rec_head[s]),
        .empty_o    (src_empty[s]),
        .count_o    ()
    );

    always_comb begin
      src_item[s] = '0;
      src_item[s].event_rec.kind = rec_head[s].axi_err ? HF_EV_RD_ERR :
                                   rec_head[s].uncorr ? HF_EV_UNCORR : HF_EV_CORRECTED;
      src_item[s].event_rec.subch = subch;
      src_item[s].event_rec.rank = rec_head[s].line[HF_SUB_LINE_W-1-:HF_RANK_W];
      if (rec_head[s].kind == HF_KIND_HOST || rec_head[s].kind == HF_KIND_RMW) begin
        src_item[s].event_rec.hosts = host_onehot(rec_head[s].host);
      end
      src_item[s].event_rec.info = rec_head[s].line;
      src_item[s].from_rec = 1'b1;
      src_item[s].uncorr = rec_head[s].uncorr && !rec_head[s].axi_err;
      src_item[s].poison = rec_head[s].uncorr || rec_head[s].axi_err;
      src_item[s].failed_only = rec_head[s].failed_only && !rec_head[s].axi_err &&
                                !rec_head[s].uncorr;
      if (!rec_head[s].axi_err && !rec_head[s].uncorr)
        src_item[s].dev_count = rec_head[s].dev_count;

      // Enter a demand scrub's line in the poison list and change nothing else
      if (rec_head[s].demand) begin
        src_item[s].uncorr    = 1'b0;
        src_item[s].no_event  = 1'b1;
        src_item[s].dev_count = '0;
      end
    end
  end

  // AXI write errors
  for (genvar s = 0; s < NumSubch; s++) begin : gen_wr_err
    localparam int unsigned Src = WrErrBase + s;

    assign src_valid[Src] = wr_err_valid_i[s];
    assign src_kind[Src]  = HF_EV_WR_ERR;

    hf_fifo #(
        .T    (logic [HF_HOST_W-1:0]),
        .Depth(PulseDepth)
    ) u_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .push_i     (wr_err_valid_i[s] && !src_full[Src]),
        .push_data_i(wr_err_host_i[s]),
        .full_o     (src_full[Src]),
        .pop_i      (src_pop[Src]),
        .pop_data_o (wr_err_head[s]),
        .empty_o    (src_empty[Src]),
        .count_o    ()
    );

    always_comb begin
      src_item[Src] = '0;
      src_item[Src].event_rec.kind = HF_EV_WR_ERR;
      src_item[Src].event_rec.subch = HF_SUBCH_W'(s);
      src_item[Src].event_rec.hosts = host_onehot(wr_err_head[s]);
    end
  end

  // Firewall violations
  for (genvar h = 0; h < NumHosts; h++) begin : gen_viol
    localparam int unsigned Src = ViolBase + h;

    assign src_valid[Src] = viol_valid_i[h];
    assign src_kind[Src]  = HF_EV_FIREWALL;

    hf_fifo #(
        .T    (hf_viol_t),
        .Depth(PulseDepth)
    ) u_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .push_i     (viol_valid_i[h] && !src_full[Src]),
        .push_data_i(viol_i[h]),
        .full_o     (src_full[Src]),
        .pop_i      (src_pop[Src]),
        .pop_data_o (viol_head[h]),
        .empty_o    (src_empty[Src]),
        .count_o    ()
    );

    always_comb begin
      src_item[Src] = '0;
      src_item[Src].event_rec.kind = HF_EV_FIREWALL;
      src_item[Src].event_rec.subch = viol_head[h].subch;
      src_item[Src].event_rec.rank = viol_head[h].line[HF_SUB_LINE_W-1-:HF_RANK_W];
      src_item[Src].event_rec.dev = HF_DEV_W'(viol_head[h].write);
      src_item[Src].event_rec.hosts = host_onehot(HF_HOST_W'(h));
      src_item[Src].event_rec.info = viol_head[h].line;
    end
  end

  // Events of other units
  for (genvar e = 0; e < NumEvSrc; e++) begin : gen_ev
    localparam int unsigned Src = EvBase + e;

    assign src_valid[Src] = ev_valid_i[e];
    assign src_kind[Src]  = ev_i[e].kind;

    hf_fifo #(
        .T    (hf_event_t),
        .Depth(PulseDepth)
    ) u_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .push_i     (ev_valid_i[e] && !src_full[Src]),
        .push_data_i(ev_i[e]),
        .full_o     (src_full[Src]),
        .pop_i      (src_pop[Src]),
        .pop_data_o (ev_head[e]),
        .empty_o    (src_empty[Src]),
        .count_o    ()
    );

    // Pass the event with no poison entry
    always_comb begin
      src_item[Src] = '0;
      src_item[Src].event_rec = ev_head[e];
    end
  end

  /* verilator lint_on PINCONNECTEMPTY */

  // Note every pulse that meets a full queue, it is counted in the overflow
  // record one cycle later
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loss_q      <= '0;
      loss_kind_q <= '0;
    end else begin
      loss_q      <= src_valid & src_full;
      loss_kind_q <= src_kind;
    end
  end

  // Take one item a cycle round robin
  /* verilator lint_off PINCONNECTEMPTY */
  hf_rr_arb #(
      .N(NumSrc)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (~src_empty),
      .take_i   (arb_take),
      .gnt_o    (arb_gnt),
      .gnt_idx_o(),
      .valid_o  (arb_valid)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_comb begin
    arb_item = '0;
    for (int unsigned i = 0; i < NumSrc; i++) begin
      if (arb_gnt[i]) arb_item = arb_item | src_item[i];
    end
  end

  assign arb_take = arb_valid && (!cur_valid_q || cur_done);
  assign src_pop = arb_take ? arb_gnt : '0;

  // Marking events go first, the dispatcher waits for a free cycle
  assign ev_port_free = !mark_valid;
  assign push_rec_ev = cur_valid_q && ev_pending_q && ev_port_free;
  assign push_full_ev = cur_valid_q && !ev_pending_q && full_pending_q && ev_port_free;

  // Updates of a record follow its own event
  assign upd_allowed = !ev_pending_q || push_rec_ev;
  assign upd_want = cur_valid_q && dev_left_q != '0 && upd_allowed;
  assign upd_go = upd_want && upd_ready;

  hf_ffs #(
      .W(HF_DEVICES)
  ) u_dev_ffs (
      .in_i    (dev_left_q),
      .valid_o (dev_next_valid),
      .idx_o   (dev_next),
      .onehot_o(dev_next_onehot)
  );

  // Word address 40 s + 10 r + device, without a multiplier
  assign rank_base = AddrW'({cur_q.event_rec.subch, 5'b0}) + AddrW'({cur_q.event_rec.subch, 3'b0}) +
                     AddrW'({cur_q.event_rec.rank, 3'b0}) + AddrW'({cur_q.event_rec.rank, 1'b0});

  assign dev_left_d = upd_go ? dev_left_q & ~dev_next_onehot : dev_left_q;

  // The poison insert always completes in the item's first cycle
  assign cur_done = cur_valid_q && dev_left_d == '0 && !(ev_pending_q && !push_rec_ev) &&
                    !(full_pending_q && !push_full_ev) && !poison_fill;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q      <= 1'b0;
      ev_pending_q     <= 1'b0;
      poison_pending_q <= 1'b0;
      full_pending_q   <= 1'b0;
      dev_left_q       <= '0;
    end else if (arb_take) begin
      cur_valid_q      <= 1'b1;
      // A line corrected on the failed group alone is counted without an
      // event, because every read of a marked rank would raise one
      ev_pending_q     <= !arb_item.failed_only && !arb_item.no_event;
      poison_pending_q <= arb_item.poison;
      full_pending_q   <= 1'b0;
      // An uncorrectable line is one update of its rank's count
      for (int unsigned d = 0; d < HF_DEVICES; d++) begin
        dev_left_q[d] <= (arb_item.uncorr && d == 0) || arb_item.dev_count[d] != '0;
      end
    end else begin
      cur_valid_q      <= cur_valid_q && !cur_done;
      ev_pending_q     <= ev_pending_q && !push_rec_ev;
      poison_pending_q <= 1'b0;
      full_pending_q   <= (full_pending_q && !push_full_ev) || poison_fill;
      dev_left_q       <= dev_left_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (arb_take) cur_q <= arb_item;
  end

  // Event of the record, with its device filled in
  always_comb begin
    rec_event = cur_q.event_rec;
    if (cur_q.from_rec) rec_event.dev = top_device(cur_q.dev_count);
  end

  always_comb begin
    full_event      = '0;
    full_event.kind = HF_EV_POISON_FULL;
    full_event.dev  = NoDevice;
    full_event.info = HF_EVENT_INFO_W'(Cfg.PoisonDepth);
  end

  // Counters
  hf_err_count #(
      .Cfg(Cfg)
  ) u_count (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .bucket_threshold_i(rt_cfg_i.bucket_threshold),
      .leak_period_i     (rt_cfg_i.leak_period),
      .spare_en_i        (rt_cfg_i.spare_en),
      .upd_want_i        (upd_want),
      .upd_ready_o       (upd_ready),
      .upd_valid_i       (upd_go),
      .upd_addr_i        (rank_base + AddrW'(dev_next)),
      .upd_subch_i       (cur_q.event_rec.subch),
      .upd_rank_i        (cur_q.event_rec.rank),
      .upd_dev_i         (dev_next),
      .upd_uncorr_i      (cur_q.uncorr),
      .upd_count_i       (cur_q.dev_count[dev_next]),
      .upd_no_bucket_i   (cur_q.failed_only),
      .stat_rd_i         (stat_rd_i && !stat_sel_i[1]),
      .stat_uncorr_i     (stat_sel_i[0]),
      .stat_idx_i        (stat_idx_i),
      .stat_data_o       (count_stat_data),
      .mark_busy_o       (mark_busy),
      .mark_valid_o      (mark_valid),
      .mark_event_o      (mark_event),
      .failed_o          (failed_o),
      .failed_dev_o      (failed_dev_o),
      .spare_valid_o     (spare_valid_o),
      .spare_o           (spare_o),
      .spare_ready_i     (spare_ready_i)
  );

  // Poison list
  hf_err_poison #(
      .Cfg(Cfg)
  ) u_poison (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .ins_i      (cur_valid_q && poison_pending_q),
      .ins_subch_i(cur_q.event_rec.subch),
      .ins_line_i (cur_q.event_rec.info),
      .fill_o     (poison_fill),
      .count_o    (poison_count),
      .full_o     (poison_full_o),
      .stat_rd_i  (stat_rd_i && stat_sel_i[1]),
      .stat_info_i(stat_sel_i[0]),
      .stat_idx_i (stat_idx_i),
      .stat_data_o(poison_stat_data)
  );

  assign poison_count_o = 9'(poison_count);

  // Event queue
  assign idle = src_empty == '1 && loss_q == '0 && !cur_valid_q && !mark_busy;
  assign evq_push = mark_valid || push_rec_ev || push_full_ev;
  assign evq_push_event = mark_valid ? mark_event : push_rec_ev ? rec_event : full_event;

  hf_err_evq #(
      .Cfg    (Cfg),
      .NumLoss(NumSrc)
  ) u_evq (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .msi_en_i    (rt_cfg_i.msi_en),
      .msi_data_i  (rt_cfg_i.msi_data),
      .push_i      (evq_push),
      .push_event_i(evq_push_event),
      .loss_i      (loss_q),
      .loss_kind_i (loss_kind_q),
      .idle_i      (idle),
      .pop_i       (evq_pop_i),
      .valid_o     (evq_valid_o),
      .head_o      (evq_head_o),
      .overflow_o  (evq_overflow_o),
      .count_o     (evq_count),
      .msi_valid_o (msi_valid_o),
      .msi_data_o  (msi_data_o),
      .msi_ready_i (msi_ready_i)
  );

  assign evq_count_o = 7'(evq_count);

  // Each unit returns zero unless it served the read
  assign stat_data_o = count_stat_data | poison_stat_data;

`ifndef SYNTHESIS
  a_one_push :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {mark_valid, push_rec_ev, push_full_ev}
  ));
  a_pop_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(src_pop));
  a_pop_nonempty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (src_pop & src_empty) == '0);
  a_upd_dev :
  assert property (@(posedge clk_i) disable iff (!rst_ni) upd_go |-> dev_next_valid);
  a_rec_event_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) upd_go |-> !ev_pending_q || push_rec_ev);
  a_done_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cur_done |-> dev_left_d == '0);
  a_demand_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      arb_take && arb_item.no_event |-> arb_item.poison && arb_item.dev_count == '0 &&
                                        !arb_item.uncorr);
  a_stat_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(stat_rd_i));
  a_stat_one_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   count_stat_data == '0 || poison_stat_data == '0);
`endif

endmodule
