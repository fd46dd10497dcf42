// Read return buffer

module hf_rdbuf
  import hf_pkg::*;
#(
    parameter hf_cfg_t Cfg = HF_CFG_DEFAULT
) (
    input logic clk_i,
    // Reset is both the flop reset and the assertion disable
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // AXI read data and write responses
    input  logic      r_valid_i,
    input  hf_axi_r_t r_i,
    output logic      r_ready_o,
    input  logic      b_valid_i,
    input  hf_axi_b_t b_i,
    output logic      b_ready_o,

    // Context records from the scheduler
    input logic                            rd_issue_valid_i,
    input logic        [    HF_RCTX_W-1:0] rd_issue_ctx_i,
    input hf_rd_meta_t                     rd_issue_meta_i,
    input logic                            wr_issue_valid_i,
    input logic        [    HF_WCTX_W-1:0] wr_issue_ctx_i,
    input hf_wr_meta_t                     wr_issue_meta_i,
    input logic        [HF_SUB_LINE_W-1:0] wr_issue_line_i,

    // Context retirement to the scheduler
    output logic                 rctx_unmatch_valid_o,
    output logic [HF_RCTX_W-1:0] rctx_unmatch_id_o,
    output logic                 rctx_free_valid_o,
    output logic [HF_RCTX_W-1:0] rctx_free_id_o,
    output logic                 wctx_unmatch_valid_o,
    output logic [HF_WCTX_W-1:0] wctx_unmatch_id_o,
    output logic                 wctx_bg_unmatch_valid_o,
    output logic [HF_WCTX_W-1:0] wctx_bg_unmatch_id_o,
    output logic                 wctx_held_valid_o,
    output logic [HF_WCTX_W-1:0] wctx_held_id_o,
    output logic                 wctx_free_valid_o,
    output logic [HF_WCTX_W-1:0] wctx_free_id_o,

    // Memory access complete, to the tracker
    output logic [1:0]                 done_valid_o,
    output logic [1:0][HF_ENTRY_W-1:0] done_entry_o,

    // Heads removed from the queues of retiring hosts
    input  logic                        disc_valid_i,
    // Only the entry, tag and kind of a removed head are kept
    /* verilator lint_off UNUSEDSIGNAL */
    input  hf_desc_t                    disc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic     [Cfg.NumHosts-1:0] disc_ready_o,
    input  logic     [Cfg.NumHosts-1:0] host_retire_i,

    // Response switch
    output logic        [Cfg.NumHosts-1:0] sw_req_o,
    input  logic                           sw_gnt_valid_i,
    input  logic        [   HF_HOST_W-1:0] sw_gnt_host_i,
    output logic                           sw_rsp_valid_o,
    output hf_int_rsp_t                    sw_rsp_o,

    // Merge path
    output logic         rmw_valid_o,
    output hf_rmw_item_t rmw_o,
    output logic         rmw_failed_only_o,
    input  logic         rmw_ready_i,

    // Background sequences: skipped write-backs, lock releases and completions
    input  logic                        skip_valid_i,
    input  hf_bg_done_t                 skip_i,
    output logic                        skip_ready_o,
    input  logic                        bg_unlock_valid_i,
    input  logic        [HF_WCTX_W-1:0] bg_unlock_wctx_i,
    output logic                        bg_done_valid_o,
    output hf_bg_done_t                 bg_done_o,

    // Corrected, uncorrectable and AXI error lines
    output logic         rec_valid_o,
    output hf_corr_rec_t rec_o,

    // Write error responses of host writes and merges
    output logic                 wr_err_valid_o,
    output logic [HF_HOST_W-1:0] wr_err_host_o
);

  localparam int unsigned NumHosts = Cfg.NumHosts;
  localparam int unsigned NumSlots = Cfg.RdCtx;
  localparam int unsigned NumWctx = Cfg.WrCtx;
  localparam int unsigned ReadyDepth = Cfg.RdCtxHostCap;
  localparam int unsigned CplDepth = Cfg.WrCtxHostCap;
  localparam int unsigned MergeDepth = Cfg.RdCtx;
  localparam int unsigned SkidDepth = 2;
  localparam int unsigned ArrivalDepth = 4;
  localparam int unsigned ArrivalCountW = $clog2(ArrivalDepth + 1);
  localparam int unsigned FlightW = 2;
  localparam int unsigned ReadyCountW = $clog2(ReadyDepth + 1);
  localparam int unsigned CplCountW = $clog2(CplDepth + 1);
  localparam int unsigned MergeCountW = $clog2(MergeDepth + 1);
  localparam int unsigned SkidCountW = $clog2(SkidDepth + 1);
  localparam int unsigned OrderCountW = $clog2(NumSlots + 1);
  localparam int unsigned BgDepth = Cfg.WrCtxRsv;
  localparam int unsigned BgCountW = $clog2(BgDepth + 1);
  localparam int unsigned DiscDepth = 2;
  localparam int unsigned DiscCountW = $clog2(DiscDepth + 1);

  // Record travelling through the fast check
  typedef struct packed {
    logic [HF_RCTX_W-1:0] slot;
    hf_rd_meta_t          meta;
  } chk_meta_t;

  // Slot word: the record copy read with the line
  typedef struct packed {
    hf_rd_meta_t          meta;
    logic [HF_DATA_W-1:0] data;
  } slot_word_t;

  // Merge item with the corrector's failed-group flag
  typedef struct packed {
    hf_rmw_item_t item;
    logic         failed_only;
  } merge_item_t;

  // Arrival order entry and its destination
  typedef struct packed {
    logic                 merge;
    logic [HF_HOST_W-1:0] host;
    logic [HF_RCTX_W-1:0] slot;
  } order_t;

  typedef struct packed {
    logic [HF_WCTX_W-1:0] wctx;
    logic                 mem_err;
  } cpl_t;

  // Checked line on its way into the slot
  typedef struct packed {
    chk_meta_t             meta;
    hf_chk_e               result;
    logic [HF_DATA_W-1:0]  data;
    logic [HF_CHECK_W-1:0] remainder;
  } arrival_t;

  typedef struct packed {
    logic                  write;
    logic [HF_TAG_W-1:0]   tag;
    logic [HF_GEN_W-1:0]   gen;
    logic [HF_ENTRY_W-1:0] entry;
  } disc_t;

  // R capture and record lookup
  logic r_valid_q;
  logic [HF_RCTX_W-1:0] r_slot_q;
  logic [HF_DATA_W-1:0] r_data_q;
  logic [HF_CHECK_W-1:0] r_user_q;
  logic [1:0] r_resp_q;
  hf_rd_meta_t rec_meta;
  chk_meta_t chk_in_meta;

  // Check output
  logic chk_valid;
  logic [HF_DATA_W-1:0] chk_data;
  hf_chk_e chk_result;
  // The corrector returns data bytes only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [HF_CHECK_W-1:0] chk_check;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [HF_CHECK_W-1:0] chk_remainder;
  chk_meta_t chk_meta;
  logic chk_mid_valid_q;
  logic [FlightW:0] r_in_flight;

  // Arrival queue, used while the slot write port is taken
  arrival_t chk_arrival;
  arrival_t arrival;
  arrival_t arrival_head;
  logic arrival_valid;
  logic arrival_push;
  logic arrival_pop;
  logic arrival_full;
  logic arrival_empty;
  logic [ArrivalCountW-1:0] arrival_count;
  logic arrival_to_corr;
  logic arrival_write;

  // Corrector
  logic corr_in_valid;
  logic arrival_skip_corr;
  logic corr_in_ready;
  logic corr_out_valid;
  logic [HF_DATA_W-1:0] corr_out_data;
  logic corr_out_uncorr;
  logic [HF_DEVICES-1:0][HF_DEV_CNT_W-1:0] corr_out_dev_count;
  logic corr_out_failed_only;
  chk_meta_t corr_out_meta;

  // Slot write
  hf_line_st_e line_state;
  logic slot_we;
  logic [HF_RCTX_W-1:0] slot_waddr;
  slot_word_t slot_wdata;
  hf_line_st_e slot_state_q[NumSlots];
  logic [NumSlots-1:0] slot_failed_only_q;
  logic [NumSlots-1:0] slot_wait_q;

  // Line records
  logic rec_valid_q;
  hf_corr_rec_t rec_q;

  // Arrival order and release
  order_t order_push_data;
  order_t order_head;
  logic order_empty;
  logic order_full;
  logic release_valid;
  // Fill levels are checked by the queues themselves
  /* verilator lint_off UNUSEDSIGNAL */
  logic [OrderCountW-1:0] order_count;
  logic [BgCountW-1:0] bg_free_count;
  logic [BgCountW-1:0] bg_rel_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Per-host ready lists and completion queues
  logic [NumHosts-1:0] ready_push;
  logic [NumHosts-1:0] ready_pop;
  logic [NumHosts-1:0] ready_full;
  logic [NumHosts-1:0] ready_empty;
  logic [NumHosts-1:0][HF_RCTX_W-1:0] ready_head;
  logic [NumHosts-1:0][ReadyCountW-1:0] ready_count;
  logic [NumHosts-1:0] ready_next;

  logic [NumHosts-1:0] cpl_push;
  logic [NumHosts-1:0] cpl_pop;
  logic [NumHosts-1:0] cpl_full;
  logic [NumHosts-1:0] cpl_empty;
  cpl_t [NumHosts-1:0] cpl_head;
  logic [NumHosts-1:0][CplCountW-1:0] cpl_count;
  logic [NumHosts-1:0] cpl_next;
  cpl_t cpl_push_data;

  logic [NumHosts-1:0] disc_push;
  logic [NumHosts-1:0] disc_pop;
  logic [NumHosts-1:0] disc_full;
  logic [NumHosts-1:0] disc_empty;
  disc_t [NumHosts-1:0] disc_head;
  logic [NumHosts-1:0][DiscCountW-1:0] disc_count;
  logic [NumHosts-1:0] disc_next;
  disc_t disc_push_data;

  // Merge queue and skid buffer
  logic merge_push;
  logic merge_pop;
  logic merge_full;
  logic merge_empty;
  logic [HF_RCTX_W-1:0] merge_head;
  logic [MergeCountW-1:0] merge_count;
  logic merge_next;
  logic merge_go;
  logic merge_hold_d;
  logic merge_hold_q;
  logic skid_push;
  logic skid_full;
  logic skid_empty;
  logic [SkidCountW-1:0] skid_count;
  merge_item_t skid_push_data;
  merge_item_t skid_head;

  // B capture and write records
  logic b_valid_q;
  logic [HF_WCTX_W-1:0] b_wctx_q;
  logic b_err_q;
  hf_wr_meta_t wr_rec_q[NumWctx];
  // Tag and generation of a write are read when its completion leaves
  /* verilator lint_off UNUSEDSIGNAL */
  hf_wr_meta_t b_rec;
  /* verilator lint_on UNUSEDSIGNAL */
  logic b_to_host;
  logic b_bg;
  logic [HF_SUB_LINE_W-1:0] b_line;

  // Write contexts of scrub and sparing, freed in idle cycles
  logic bg_free_push;
  logic bg_free_pop;
  logic bg_free_full;
  logic bg_free_empty;
  logic [HF_WCTX_W-1:0] bg_free_head;

  // Lock releases of skipped write-backs and unlocked sparing lines
  logic unlock_valid_q;
  logic [HF_WCTX_W-1:0] unlock_wctx_q;
  logic skip_take;
  logic bg_rel_push;
  logic [HF_WCTX_W-1:0] bg_rel_wctx;
  logic bg_rel_pop;
  logic bg_rel_full;
  logic bg_rel_empty;
  logic [HF_WCTX_W-1:0] bg_rel_head;
  logic bg_done_valid_q;
  hf_bg_done_t bg_done_q;

  // Grant stage
  logic [NumHosts-1:0] gnt_onehot;
  logic gnt_pick_cpl;
  logic gnt_pick_disc;
  logic [HF_RCTX_W-1:0] gnt_slot;
  cpl_t gnt_cpl;
  disc_t gnt_disc;
  logic [NumHosts-1:0] prefer_cpl_q;
  logic [NumHosts-1:0] sw_req_q;

  // Slot read stage
  logic s1_valid_q;
  logic s1_cpl_q;
  logic s1_disc_q;
  logic [HF_HOST_W-1:0] s1_host_q;
  logic [HF_RCTX_W-1:0] s1_slot_q;
  cpl_t s1_cpl_data_q;
  disc_t s1_disc_data_q;
  logic s1_read;
  logic slot_re;
  logic [HF_RCTX_W-1:0] slot_raddr;
  slot_word_t slot_rdata;
  // Kind and host of the record are known from the grant
  /* verilator lint_off UNUSEDSIGNAL */
  hf_wr_meta_t s1_wr_rec;
  /* verilator lint_on UNUSEDSIGNAL */

  // Response stage
  logic s2_valid_q;
  logic s2_cpl_q;
  logic s2_disc_q;
  logic s2_disc_write_q;
  logic s2_merge_q;
  logic [HF_HOST_W-1:0] s2_host_q;
  hf_line_st_e s2_state_q;
  logic s2_failed_only_q;
  logic [HF_TAG_W-1:0] s2_tag_q;
  logic [HF_GEN_W-1:0] s2_gen_q;
  logic [HF_ENTRY_W-1:0] s2_entry_q;
  logic s2_mem_err_q;

  assign b_ready_o = 1'b1;

  // R path

  // Store read records at issue
  hf_ram_1r1w #(
      .Depth(NumSlots),
      .Width($bits(hf_rd_meta_t))
  ) u_rec_ram (
      .clk_i  (clk_i),
      .we_i   (rd_issue_valid_i),
      .waddr_i(rd_issue_ctx_i),
      .wdata_i(rd_issue_meta_i),
      .wmask_i('1),
      .re_i   (r_valid_i && r_ready_o),
      .raddr_i(r_i.id[HF_RCTX_W-1:0]),
      .rdata_o(rec_meta)
  );

  // Take R only when the arrival queue can hold every beat already in the check
  assign r_in_flight = (FlightW + 1)'(r_valid_q) + (FlightW + 1)'(chk_mid_valid_q) +
                       (FlightW + 1)'(chk_valid);
  assign r_ready_o = (ArrivalCountW + 1)'(arrival_count) + (ArrivalCountW + 1)'(r_in_flight) <
                     (ArrivalCountW + 1)'(ArrivalDepth);

  // Capture R beside the record read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q       <= 1'b0;
      chk_mid_valid_q <= 1'b0;
    end else begin
      r_valid_q       <= r_valid_i && r_ready_o;
      chk_mid_valid_q <= r_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_valid_i && r_ready_o) begin
      r_slot_q <= r_i.id[HF_RCTX_W-1:0];
      r_data_q <= r_i.data;
      r_user_q <= r_i.user;
      r_resp_q <= r_i.resp;
    end
  end

  // Run the fast check
  assign chk_in_meta.slot = r_slot_q;
  assign chk_in_meta.meta = rec_meta;

  hf_ecc_check #(
      .meta_t(chk_meta_t)
  ) u_check (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .in_valid_i     (r_valid_q),
      .in_data_i      (r_data_q),
      .in_user_i      (r_user_q),
      .in_resp_i      (r_resp_q),
      .in_layout_i    (rec_meta.layout),
      .in_meta_i      (chk_in_meta),
      .out_valid_o    (chk_valid),
      .out_data_o     (chk_data),
      .out_check_o    (chk_check),
      .out_remainder_o(chk_remainder),
      .out_chk_o      (chk_result),
      .out_meta_o     (chk_meta)
  );

  // Write every line into its slot on arrival, through the queue when the port is taken
  assign chk_arrival.meta = chk_meta;
  assign chk_arrival.result = chk_result;
  assign chk_arrival.data = chk_data;
  assign chk_arrival.remainder = chk_remainder;

  assign arrival_valid = chk_valid || !arrival_empty;
  assign arrival = arrival_empty ? chk_arrival : arrival_head;

  // Decide whether the line needs the corrector
  // A plain read of a retiring host is discarded at its port, so it skips the corrector. Merge
  // reads always take it, because their write-back stores the result under a valid code.
  assign arrival_skip_corr = arrival.meta.meta.kind == HF_KIND_HOST &&
                             host_retire_i[arrival.meta.meta.host];
  assign arrival_to_corr = arrival.result == HF_CHK_CORRECT && !arrival_skip_corr;

  assign corr_in_valid = arrival_valid && arrival_to_corr && !corr_out_valid;
  assign arrival_write = arrival_valid && !corr_out_valid && (!arrival_to_corr || corr_in_ready);
  assign arrival_pop = arrival_write && !arrival_empty;
  assign arrival_push = chk_valid && !(arrival_write && arrival_empty);

  hf_fifo #(
      .T    (arrival_t),
      .Depth(ArrivalDepth)
  ) u_arrival (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .push_i     (arrival_push),
      .push_data_i(chk_arrival),
      .full_o     (arrival_full),
      .pop_i      (arrival_pop),
      .pop_data_o (arrival_head),
      .empty_o    (arrival_empty),
      .count_o    (arrival_count)
  );

  // Correct lines in arrival order
  hf_corrector #(
      .Cfg   (Cfg),
      .meta_t(chk_meta_t)
  ) u_corrector (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .in_valid_i       (corr_in_valid),
      .in_ready_o       (corr_in_ready),
      .in_data_i        (arrival.data),
      .in_check_i       ('0),
      .in_remainder_i   (arrival.remainder),
      .in_layout_i      (arrival.meta.meta.layout),
      .in_meta_i        (arrival.meta),
      .out_valid_o      (corr_out_valid),
      .out_ready_i      (1'b1),
      .out_data_o       (corr_out_data),
      .out_uncorr_o     (corr_out_uncorr),
      .out_dev_count_o  (corr_out_dev_count),
      .out_failed_only_o(corr_out_failed_only),
      .out_meta_o       (corr_out_meta)
  );

  // Map the verdict to the line state, a corrector line is final only when it returns
  always_comb begin
    unique case (arrival.result)
      HF_CHK_CLEAN:  line_state = HF_LINE_CLEAN;
      HF_CHK_POISON: line_state = HF_LINE_POISON;
      default:       line_state = HF_LINE_UNCORR;
    endcase
  end

  // Give the corrected line the write port first
  assign slot_we = corr_out_valid || arrival_write;
  assign slot_waddr = corr_out_valid ? corr_out_meta.slot : arrival.meta.slot;
  assign slot_wdata.meta = corr_out_valid ? corr_out_meta.meta : arrival.meta.meta;
  assign slot_wdata.data = corr_out_valid ? corr_out_data : arrival.data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < NumSlots; i++) slot_state_q[i] <= HF_LINE_CLEAN;
      slot_wait_q        <= '0;
      slot_failed_only_q <= '0;
    end else if (corr_out_valid) begin
      slot_state_q[corr_out_meta.slot] <= corr_out_uncorr ? HF_LINE_UNCORR : HF_LINE_CORRECTED;
      slot_wait_q[corr_out_meta.slot] <= 1'b0;
      slot_failed_only_q[corr_out_meta.slot] <= corr_out_failed_only && !corr_out_uncorr;
    end else if (arrival_write) begin
      slot_state_q[arrival.meta.slot]       <= line_state;
      slot_wait_q[arrival.meta.slot]        <= arrival_to_corr;
      slot_failed_only_q[arrival.meta.slot] <= 1'b0;
    end
  end

  // Record corrector results and AXI read errors as they are written
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) rec_valid_q <= 1'b0;
    else rec_valid_q <= corr_out_valid || (arrival_write && arrival.result == HF_CHK_AXI_ERR);
  end

  always_ff @(posedge clk_i) begin
    if (corr_out_valid) begin
      rec_q.kind        <= corr_out_meta.meta.kind;
      rec_q.host        <= corr_out_meta.meta.host;
      rec_q.line        <= corr_out_meta.meta.line;
      rec_q.uncorr      <= corr_out_uncorr;
      rec_q.axi_err     <= 1'b0;
      rec_q.dev_count   <= corr_out_dev_count;
      rec_q.failed_only <= corr_out_failed_only;
    end else if (arrival_write) begin
      rec_q.kind        <= arrival.meta.meta.kind;
      rec_q.host        <= arrival.meta.meta.host;
      rec_q.line        <= arrival.meta.meta.line;
      rec_q.uncorr      <= 1'b1;
      rec_q.axi_err     <= 1'b1;
      rec_q.dev_count   <= '0;
      rec_q.failed_only <= 1'b0;
    end
  end

  assign rec_valid_o = rec_valid_q;
  assign rec_o = rec_q;

  // Leave line matching and report the access done
  assign rctx_unmatch_valid_o = chk_valid;
  assign rctx_unmatch_id_o = chk_meta.slot;
  assign done_valid_o[0] = chk_valid && chk_meta.meta.kind == HF_KIND_HOST;
  assign done_entry_o[0] = chk_meta.meta.entry;

  // Arrival order and release

  // Queue slots in R arrival order
  assign order_push_data.merge = arrival.meta.meta.kind != HF_KIND_HOST;
  assign order_push_data.host = arrival.meta.meta.host;
  assign order_push_data.slot = arrival.meta.slot;

  hf_fifo #(
      .T    (order_t),
      .Depth(NumSlots)
  ) u_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .push_i     (arrival_write),
      .push_data_i(order_push_data),
      .full_o     (order_full),
      .pop_i      (release_valid),
      .pop_data_o (order_head),
      .empty_o    (order_empty),
      .count_o    (order_count)
  );

  // Release the oldest slot once the corrector has returned it
  assign release_valid = !order_empty && !slot_wait_q[order_head.slot];
  assign merge_push = release_valid && order_head.merge;

  for (genvar h = 0; h < NumHosts; h++) begin : gen_host
    assign ready_push[h] = release_valid && !order_head.merge && order_head.host == HF_HOST_W'(h);

    hf_fifo #(
        .T    (logic [HF_RCTX_W-1:0]),
        .Depth(ReadyDepth)
    ) u_ready (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .push_i     (ready_push[h]),
        .push_data_i(order_head.slot),
        .full_o     (ready_full[h]),
        .pop_i      (ready_pop[h]),
        .pop_data_o (ready_head[h]),
        .empty_o    (ready_empty[h]),
        .count_o    (ready_count[h])
    );

    assign cpl_push[h] = b_valid_q && b_to_host && b_rec.host == HF_HOST_W'(h);

    hf_fifo #(
        .T    (cpl_t),
        .Depth(CplDepth)
    ) u_cpl (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .push_i     (cpl_push[h]),
        .push_data_i(cpl_push_data),
        .full_o     (cpl_full[h]),
        .pop_i      (cpl_pop[h]),
        .pop_data_o (cpl_head[h]),
        .empty_o    (cpl_empty[h]),
        .count_o    (cpl_count[h])
    );

    assign disc_push[h] = disc_valid_i && disc_i.host == HF_HOST_W'(h);
    assign disc_ready_o[h] = !disc_full[h];

    hf_fifo #(
        .T    (disc_t),
        .Depth(DiscDepth)
    ) u_disc (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .push_i     (disc_push[h]),
        .push_data_i(disc_push_data),
        .full_o     (disc_full[h]),
        .pop_i      (disc_pop[h]),
        .pop_data_o (disc_head[h]),
        .empty_o    (disc_empty[h]),
        .count_o    (disc_count[h])
    );

    // Look ahead one cycle so that a host is never granted more than it holds
    assign ready_next[h] = ready_push[h] || ready_count[h] > ReadyCountW'(1) ||
                           (!ready_empty[h] && !ready_pop[h]);
    assign cpl_next[h] = cpl_push[h] || cpl_count[h] > CplCountW'(1) ||
                         (!cpl_empty[h] && !cpl_pop[h]);
    assign disc_next[h] = disc_push[h] || disc_count[h] > DiscCountW'(1) ||
                          (!disc_empty[h] && !disc_pop[h]);
  end

  // Keep the entry of a removed head, which goes to its port to be freed
  always_comb begin
    disc_push_data       = '0;
    disc_push_data.write = disc_i.opcode != HF_OP_RD;
    disc_push_data.tag   = disc_i.tag;
    disc_push_data.gen   = disc_i.gen;
    disc_push_data.entry = disc_i.entry;
  end

  // B path

  // Store write records at issue
  always_ff @(posedge clk_i) begin
    if (wr_issue_valid_i) wr_rec_q[wr_issue_ctx_i] <= wr_issue_meta_i;
  end

  // Keep the line of every write context for the background completion
  hf_ram_1r1w #(
      .Depth(NumWctx),
      .Width(HF_SUB_LINE_W)
  ) u_line_ram (
      .clk_i  (clk_i),
      .we_i   (wr_issue_valid_i),
      .waddr_i(wr_issue_ctx_i),
      .wdata_i(wr_issue_line_i),
      .wmask_i('1),
      .re_i   (b_valid_i),
      .raddr_i(b_i.id[HF_WCTX_W-1:0]),
      .rdata_o(b_line)
  );

  // Capture B
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) b_valid_q <= 1'b0;
    else b_valid_q <= b_valid_i;
  end

  always_ff @(posedge clk_i) begin
    if (b_valid_i) begin
      b_wctx_q <= b_i.id[HF_WCTX_W-1:0];
      b_err_q  <= b_i.resp != HF_AXI_OKAY;
    end
  end

  // Queue the completion or the background free
  assign b_rec = wr_rec_q[b_wctx_q];
  // A sparing line keeps its lock after B until the engine releases it
  assign b_to_host = b_rec.kind inside {HF_KIND_HOST, HF_KIND_RMW};
  assign b_bg = !b_to_host;
  assign cpl_push_data.wctx = b_wctx_q;
  assign cpl_push_data.mem_err = b_err_q;
  assign bg_free_push = b_valid_q && b_rec.kind == HF_KIND_SCRUB;

  assign wctx_unmatch_valid_o = b_valid_q && b_rec.kind != HF_KIND_SPARE;
  assign wctx_unmatch_id_o = b_wctx_q;
  assign wctx_held_valid_o = b_valid_q && b_rec.kind == HF_KIND_SPARE;
  assign wctx_held_id_o = b_wctx_q;
  assign done_valid_o[1] = b_valid_q && b_to_host;
  assign wr_err_valid_o = b_valid_q && b_to_host && b_err_q;
  assign wr_err_host_o = b_rec.host;
  assign done_entry_o[1] = b_rec.entry;

  hf_fifo #(
      .T    (logic [HF_WCTX_W-1:0]),
      .Depth(BgDepth)
  ) u_bg_free (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .push_i     (bg_free_push),
      .push_data_i(b_wctx_q),
      .full_o     (bg_free_full),
      .pop_i      (bg_free_pop),
      .pop_data_o (bg_free_head),
      .empty_o    (bg_free_empty),
      .count_o    (bg_free_count)
  );

  // Release a lock on the second unmatch port, an unlock before a skipped write-back
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) unlock_valid_q <= 1'b0;
    else unlock_valid_q <= bg_unlock_valid_i;
  end

  always_ff @(posedge clk_i) begin
    if (bg_unlock_valid_i) unlock_wctx_q <= bg_unlock_wctx_i;
  end

  assign skip_ready_o = !unlock_valid_q && !(b_valid_q && b_bg);
  assign skip_take = skip_valid_i && skip_ready_o;
  assign bg_rel_push = unlock_valid_q || skip_take;
  assign bg_rel_wctx = unlock_valid_q ? unlock_wctx_q : skip_i.wctx;

  assign wctx_bg_unmatch_valid_o = bg_rel_push;
  assign wctx_bg_unmatch_id_o = bg_rel_wctx;

  hf_fifo #(
      .T    (logic [HF_WCTX_W-1:0]),
      .Depth(BgDepth)
  ) u_bg_rel (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .push_i     (bg_rel_push),
      .push_data_i(bg_rel_wctx),
      .full_o     (bg_rel_full),
      .pop_i      (bg_rel_pop),
      .pop_data_o (bg_rel_head),
      .empty_o    (bg_rel_empty),
      .count_o    (bg_rel_count)
  );

  // Report each background sequence once, at its B or at its skipped write-back
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) bg_done_valid_q <= 1'b0;
    else bg_done_valid_q <= (b_valid_q && b_bg) || skip_take;
  end

  always_ff @(posedge clk_i) begin
    if (b_valid_q && b_bg) begin
      bg_done_q.kind    <= b_rec.kind;
      bg_done_q.line    <= b_line;
      bg_done_q.wctx    <= b_wctx_q;
      bg_done_q.written <= 1'b1;
      bg_done_q.err     <= b_err_q;
    end else if (skip_take) begin
      bg_done_q <= skip_i;
    end
  end

  assign bg_done_valid_o = bg_done_valid_q;
  assign bg_done_o = bg_done_q;

  // Grant stage

  // Pick a removed head first, then the read or the completion of the
  // granted host, alternating
  always_comb begin
    gnt_onehot    = '0;
    gnt_pick_cpl  = 1'b0;
    gnt_pick_disc = 1'b0;
    gnt_slot      = '0;
    gnt_cpl       = '0;
    gnt_disc      = '0;
    for (int unsigned h = 0; h < NumHosts; h++) begin
      if (sw_gnt_valid_i && sw_gnt_host_i == HF_HOST_W'(h)) begin
        gnt_onehot[h] = 1'b1;
        gnt_pick_disc = !disc_empty[h];
        gnt_pick_cpl  = disc_empty[h] && !cpl_empty[h] && (ready_empty[h] || prefer_cpl_q[h]);
        gnt_slot      = ready_head[h];
        gnt_cpl       = cpl_head[h];
        gnt_disc      = disc_head[h];
      end
    end
  end

  assign ready_pop = gnt_onehot & {NumHosts{!gnt_pick_cpl && !gnt_pick_disc}};
  assign cpl_pop   = gnt_onehot & {NumHosts{gnt_pick_cpl}};
  assign disc_pop  = gnt_onehot & {NumHosts{gnt_pick_disc}};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefer_cpl_q <= '0;
    end else begin
      for (int unsigned h = 0; h < NumHosts; h++) begin
        if (gnt_onehot[h] && !gnt_pick_disc && !ready_empty[h] && !cpl_empty[h]) begin
          prefer_cpl_q[h] <= !gnt_pick_cpl;
        end
      end
    end
  end

  // Keep the port free for the merge one cycle in two while it has work
  assign merge_next   = merge_push || merge_count > MergeCountW'(1) || (!merge_empty && !merge_pop);
  assign merge_hold_d = merge_next && !skid_full && !merge_hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merge_hold_q <= 1'b0;
      sw_req_q     <= '0;
    end else begin
      merge_hold_q <= merge_hold_d;
      sw_req_q     <= (ready_next | cpl_next | disc_next) & {NumHosts{!merge_hold_d}};
    end
  end

  assign sw_req_o = sw_req_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) s1_valid_q <= 1'b0;
    else s1_valid_q <= sw_gnt_valid_i;
  end

  always_ff @(posedge clk_i) begin
    if (sw_gnt_valid_i) begin
      s1_cpl_q       <= gnt_pick_cpl;
      s1_disc_q      <= gnt_pick_disc;
      s1_host_q      <= sw_gnt_host_i;
      s1_slot_q      <= gnt_slot;
      s1_cpl_data_q  <= gnt_cpl;
      s1_disc_data_q <= gnt_disc;
    end
  end

  // Slot read stage

  // Share the read port, a granted response first
  assign s1_read = s1_valid_q && !s1_cpl_q && !s1_disc_q;
  assign merge_go = !s1_valid_q && !merge_empty &&
                    (skid_count + SkidCountW'(s2_merge_q)) < SkidCountW'(SkidDepth);
  assign merge_pop = merge_go;
  assign slot_re = s1_read || merge_go;
  assign slot_raddr = s1_valid_q ? s1_slot_q : merge_head;

  hf_ram_1r1w #(
      .Depth(NumSlots),
      .Width($bits(slot_word_t))
  ) u_slot_ram (
      .clk_i  (clk_i),
      .we_i   (slot_we),
      .waddr_i(slot_waddr),
      .wdata_i(slot_wdata),
      .wmask_i('1),
      .re_i   (slot_re),
      .raddr_i(slot_raddr),
      .rdata_o(slot_rdata)
  );

  hf_fifo #(
      .T    (logic [HF_RCTX_W-1:0]),
      .Depth(MergeDepth)
  ) u_merge (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .push_i     (merge_push),
      .push_data_i(order_head.slot),
      .full_o     (merge_full),
      .pop_i      (merge_pop),
      .pop_data_o (merge_head),
      .empty_o    (merge_empty),
      .count_o    (merge_count)
  );

  // Free the read context as its slot is read
  assign rctx_free_valid_o = slot_re;
  assign rctx_free_id_o = slot_raddr;

  // Free the write context as its completion goes out
  assign s1_wr_rec = wr_rec_q[s1_cpl_data_q.wctx];
  assign bg_free_pop = !(s1_valid_q && s1_cpl_q) && !bg_free_empty;
  assign bg_rel_pop = !(s1_valid_q && s1_cpl_q) && bg_free_empty && !bg_rel_empty;
  assign wctx_free_valid_o = (s1_valid_q && s1_cpl_q) || !bg_free_empty || !bg_rel_empty;
  assign wctx_free_id_o = (s1_valid_q && s1_cpl_q) ? s1_cpl_data_q.wctx :
                          !bg_free_empty ? bg_free_head : bg_rel_head;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_merge_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
      s2_merge_q <= merge_go;
    end
  end

  always_ff @(posedge clk_i) begin
    if (slot_re) begin
      s2_state_q       <= slot_state_q[slot_raddr];
      s2_failed_only_q <= slot_failed_only_q[slot_raddr];
    end
    if (s1_valid_q) begin
      s2_cpl_q        <= s1_cpl_q;
      s2_disc_q       <= s1_disc_q;
      s2_disc_write_q <= s1_disc_data_q.write;
      s2_host_q       <= s1_host_q;
      s2_tag_q        <= s1_disc_q ? s1_disc_data_q.tag : s1_wr_rec.tag;
      s2_gen_q        <= s1_disc_q ? s1_disc_data_q.gen : s1_wr_rec.gen;
      s2_entry_q      <= s1_disc_q ? s1_disc_data_q.entry : s1_wr_rec.entry;
      s2_mem_err_q    <= s1_cpl_data_q.mem_err;
    end
  end

  // Response stage

  // Form the response from the slot word or the write record
  always_comb begin
    sw_rsp_o = '0;
    sw_rsp_o.host = s2_host_q;
    if (s2_disc_q) begin
      sw_rsp_o.kind  = s2_disc_write_q ? HF_RSP_CPL : HF_RSP_DATA;
      sw_rsp_o.tag   = s2_tag_q;
      sw_rsp_o.gen   = s2_gen_q;
      sw_rsp_o.entry = s2_entry_q;
    end else if (s2_cpl_q) begin
      sw_rsp_o.kind   = HF_RSP_CPL;
      sw_rsp_o.tag    = s2_tag_q;
      sw_rsp_o.gen    = s2_gen_q;
      sw_rsp_o.entry  = s2_entry_q;
      sw_rsp_o.status = s2_mem_err_q ? HF_ST_MEM_ERR : HF_ST_OK;
    end else begin
      sw_rsp_o.kind   = HF_RSP_DATA;
      sw_rsp_o.tag    = slot_rdata.meta.tag;
      sw_rsp_o.gen    = slot_rdata.meta.gen;
      sw_rsp_o.entry  = slot_rdata.meta.entry;
      sw_rsp_o.status = HF_ST_OK;
      sw_rsp_o.poison = s2_state_q inside {HF_LINE_POISON, HF_LINE_UNCORR};
      sw_rsp_o.data   = slot_rdata.data;
    end
  end

  assign sw_rsp_valid_o = s2_valid_q;

  // Hold merge items until the merge unit takes them
  assign skid_push = s2_merge_q;
  assign skid_push_data.item.meta = slot_rdata.meta;
  assign skid_push_data.item.state = s2_state_q;
  assign skid_push_data.item.data = slot_rdata.data;
  assign skid_push_data.failed_only = s2_failed_only_q;

  hf_fifo #(
      .T    (merge_item_t),
      .Depth(SkidDepth)
  ) u_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .push_i     (skid_push),
      .push_data_i(skid_push_data),
      .full_o     (skid_full),
      .pop_i      (rmw_valid_o && rmw_ready_i),
      .pop_data_o (skid_head),
      .empty_o    (skid_empty),
      .count_o    (skid_count)
  );

  assign rmw_valid_o = !skid_empty;
  assign rmw_o = skid_head.item;
  assign rmw_failed_only_o = skid_head.failed_only;

`ifndef SYNTHESIS
  // Context lifetimes, kept for the assertions only
  logic [NumSlots-1:0] slot_busy_q;
  logic [NumSlots-1:0] slot_filled_q;
  logic [ NumWctx-1:0] wctx_busy_q;
  logic [ NumWctx-1:0] wctx_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_busy_q   <= '0;
      slot_filled_q <= '0;
      wctx_busy_q   <= '0;
      wctx_done_q   <= '0;
    end else begin
      if (rd_issue_valid_i) slot_busy_q[rd_issue_ctx_i] <= 1'b1;
      if (rctx_free_valid_o) begin
        slot_busy_q[rctx_free_id_o]   <= 1'b0;
        slot_filled_q[rctx_free_id_o] <= 1'b0;
      end
      if (chk_valid) slot_filled_q[chk_meta.slot] <= 1'b1;
      if (wr_issue_valid_i) wctx_busy_q[wr_issue_ctx_i] <= 1'b1;
      if (b_valid_q) wctx_done_q[b_wctx_q] <= 1'b1;
      if (skip_take) wctx_done_q[skip_i.wctx] <= 1'b1;
      if (wctx_free_valid_o) begin
        wctx_busy_q[wctx_free_id_o] <= 1'b0;
        wctx_done_q[wctx_free_id_o] <= 1'b0;
      end
    end
  end

  // Background sequences: open from issue to their completion, and sparing
  // lines locked from B to their unlock
  logic [NumWctx-1:0] bg_open_q;
  logic [NumWctx-1:0] spare_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bg_open_q    <= '0;
      spare_held_q <= '0;
    end else begin
      if (wr_issue_valid_i && wr_issue_meta_i.kind inside {HF_KIND_SCRUB, HF_KIND_SPARE}) begin
        bg_open_q[wr_issue_ctx_i] <= 1'b1;
      end
      if (bg_done_valid_q) bg_open_q[bg_done_q.wctx] <= 1'b0;
      if (b_valid_q && b_rec.kind == HF_KIND_SPARE) spare_held_q[b_wctx_q] <= 1'b1;
      if (unlock_valid_q) spare_held_q[unlock_wctx_q] <= 1'b0;
    end
  end

  a_bg_done_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   bg_done_valid_o |-> bg_open_q[bg_done_o.wctx]);
  a_bg_done_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   bg_done_valid_o |-> bg_done_o.kind inside {HF_KIND_SCRUB, HF_KIND_SPARE} &&
                                       (bg_done_o.written || bg_done_o.kind == HF_KIND_SCRUB));
  a_unlock_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   unlock_valid_q |-> spare_held_q[unlock_wctx_q] && wctx_busy_q[unlock_wctx_q]);
  a_skip_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   skip_take |-> skip_i.kind == HF_KIND_SCRUB && !skip_i.written &&
                                 bg_open_q[skip_i.wctx] && !wctx_done_q[skip_i.wctx]);
  a_skip_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   skip_valid_i && !skip_ready_o |=> skip_valid_i && $stable(
      skip_i
  ));

  initial begin
    assert (BgDepth > 0)
    else $fatal(1, "hf_rdbuf needs WrCtxRsv above 0");
    assert (NumSlots == (1 << HF_RCTX_W))
    else $fatal(1, "hf_rdbuf needs RdCtx == 2**HF_RCTX_W");
    assert (NumWctx == (1 << HF_WCTX_W))
    else $fatal(1, "hf_rdbuf needs WrCtx == 2**HF_WCTX_W");
  end

  // Known controls
  a_ctrl_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {
        r_valid_i,
        b_valid_i,
        rd_issue_valid_i,
        wr_issue_valid_i,
        disc_valid_i,
        sw_gnt_valid_i,
        rmw_ready_i,
        skip_valid_i,
        bg_unlock_valid_i
      }
  ));

  // AXI identifiers name live contexts
  a_r_id_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   r_valid_i |-> r_i.id[HF_AXI_ID_W-1:HF_RCTX_W] == '0 && r_i.last);
  a_b_id_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   b_valid_i |-> b_i.id[HF_AXI_ID_W-1:HF_WCTX_W] == '0);
  a_r_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   r_valid_i |-> slot_busy_q[r_i.id[HF_RCTX_W-1:0]]);
  a_b_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   b_valid_i |-> wctx_busy_q[b_i.id[HF_WCTX_W-1:0]] &&
                                 !wctx_done_q[b_i.id[HF_WCTX_W-1:0]]);
  a_rd_issue_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rd_issue_valid_i |-> !slot_busy_q[rd_issue_ctx_i]);
  a_wr_issue_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wr_issue_valid_i |-> !wctx_busy_q[wr_issue_ctx_i]);
  a_slot_fill_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   chk_valid |-> slot_busy_q[chk_meta.slot] && !slot_filled_q[chk_meta.slot]);
  a_rctx_free_filled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rctx_free_valid_o |-> slot_busy_q[rctx_free_id_o] &&
                                         slot_filled_q[rctx_free_id_o]);
  a_wctx_free_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wctx_free_valid_o |-> wctx_busy_q[wctx_free_id_o] &&
                                         wctx_done_q[wctx_free_id_o]);

  // Queues never overflow because of the context caps
  a_order_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) arrival_write |-> !order_full);
  a_arrival_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) arrival_push |-> !arrival_full);
  a_r_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   r_valid_i && !r_ready_o |=> r_valid_i && $stable(
      r_i
  ));

  // Corrected lines return to slots that wait for them, one result per line
  a_corr_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   corr_out_valid |-> slot_wait_q[corr_out_meta.slot]);
  a_corr_enter :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   corr_in_valid && corr_in_ready |-> !slot_wait_q[arrival.meta.slot]);
  a_release_final :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   release_valid |-> slot_filled_q[order_head.slot]);
  a_ready_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (ready_push & ready_full) == '0);
  a_cpl_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (cpl_push & cpl_full) == '0);
  a_merge_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) merge_push |-> !merge_full);
  a_bg_free_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bg_free_push |-> !bg_free_full);
  a_bg_rel_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bg_rel_push |-> !bg_rel_full);
  a_skid_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) skid_push |-> !skid_full);
  a_release_host :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   release_valid && !order_head.merge |-> 32'(order_head.host) < NumHosts);
  a_cpl_host :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   b_valid_q && b_to_host |-> 32'(b_rec.host) < NumHosts);

  // Grants only for requesting hosts, response two cycles later
  a_gnt_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   sw_gnt_valid_i |-> gnt_onehot != '0 && (gnt_onehot & ~sw_req_o) == '0);
  a_gnt_item :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   sw_gnt_valid_i |-> (ready_pop | cpl_pop | disc_pop) != '0 &&
                                      ((ready_pop & ready_empty) | (cpl_pop & cpl_empty) |
                                       (disc_pop & disc_empty)) == '0);

  // Removed heads come only from retiring hosts and fit their queue
  a_disc_retiring :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   disc_valid_i |-> 32'(disc_i.host) < NumHosts && host_retire_i[disc_i.host]);
  a_disc_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (disc_push & disc_full) == '0);
  a_disc_for_retiring :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (~disc_empty & ~host_retire_i) == '0);
  a_rsp_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sw_gnt_valid_i |-> ##2 sw_rsp_valid_o);
  a_rsp_no_extra :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sw_rsp_valid_o |-> $past(
      sw_gnt_valid_i, 2
  ));
  a_merge_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) merge_hold_q |-> sw_req_o == '0);

  // One use of the slot read port per cycle
  a_one_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(s1_read && merge_go));

  // Merge handshake holds its item
  a_rmw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rmw_valid_o && !rmw_ready_i |=> rmw_valid_o && $stable(
      rmw_o
  ));
`endif

endmodule
