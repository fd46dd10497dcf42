// Read return buffer

module hf_rdbuf
  import hf_pkg::*;
  import hf_rdbuf_pkg::*;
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
    output logic                 cpl_sent_valid_o,
    output logic [HF_HOST_W-1:0] cpl_sent_host_o,

    // Memory access complete, to the tracker
    output logic [1:0]                 done_valid_o,
    output logic [1:0][HF_ENTRY_W-1:0] done_entry_o,
    output logic [1:0][ HF_HOST_W-1:0] done_host_o,

    // Heads removed from the queues of retiring hosts, and their entries
    input  logic                        disc_valid_i,
    input  hf_desc_t                    disc_i,
    output logic     [Cfg.NumHosts-1:0] disc_ready_o,
    input  logic     [Cfg.NumHosts-1:0] host_retire_i,
    output logic                        drop_valid_o,
    output logic     [  HF_ENTRY_W-1:0] drop_entry_o,
    output logic     [   HF_HOST_W-1:0] drop_host_o,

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

  // Fast check
  logic chk_in_valid;
  chk_in_t chk_in;
  logic chk_valid;
  chk_meta_t chk_meta;
  chk_line_t chk_line;
  // The corrector returns data bytes only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [HF_CHECK_W-1:0] chk_check;
  /* verilator lint_on UNUSEDSIGNAL */

  // Corrector
  logic corr_in_valid;
  logic corr_in_ready;
  corr_in_t corr_in;
  logic corr_out_valid;
  corr_out_t corr_out;

  // Release and completions
  logic release_valid;
  order_t order_head;
  logic cpl_valid;
  logic [HF_HOST_W-1:0] cpl_host;
  cpl_t cpl_data;

  // Slot read port
  logic slot_re;
  logic [HF_RCTX_W-1:0] slot_raddr;
  slot_word_t slot_rdata;
  hf_line_st_e slot_state;
  logic slot_failed_only;

  // Fill slots from R
  hf_rdbuf_slots #(
      .Cfg(Cfg)
  ) u_slots (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .r_valid_i         (r_valid_i),
      .r_i               (r_i),
      .r_ready_o         (r_ready_o),
      .rd_issue_valid_i  (rd_issue_valid_i),
      .rd_issue_ctx_i    (rd_issue_ctx_i),
      .rd_issue_meta_i   (rd_issue_meta_i),
      .host_retire_i     (host_retire_i),
      .chk_in_valid_o    (chk_in_valid),
      .chk_in_o          (chk_in),
      .chk_valid_i       (chk_valid),
      .chk_i             (chk_line),
      .corr_in_valid_o   (corr_in_valid),
      .corr_in_ready_i   (corr_in_ready),
      .corr_in_o         (corr_in),
      .corr_out_valid_i  (corr_out_valid),
      .corr_out_i        (corr_out),
      .rec_valid_o       (rec_valid_o),
      .rec_o             (rec_o),
      .release_valid_o   (release_valid),
      .release_o         (order_head),
      .slot_re_i         (slot_re),
      .slot_raddr_i      (slot_raddr),
      .slot_rdata_o      (slot_rdata),
      .slot_state_o      (slot_state),
      .slot_failed_only_o(slot_failed_only)
  );

  // Run the fast check
  hf_ecc_check #(
      .meta_t(chk_meta_t)
  ) u_check (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .in_valid_i     (chk_in_valid),
      .in_data_i      (chk_in.data),
      .in_user_i      (chk_in.user),
      .in_resp_i      (chk_in.resp),
      .in_layout_i    (chk_in.meta.meta.layout),
      .in_meta_i      (chk_in.meta),
      .out_valid_o    (chk_valid),
      .out_data_o     (chk_line.data),
      .out_check_o    (chk_check),
      .out_remainder_o(chk_line.remainder),
      .out_chk_o      (chk_line.result),
      .out_meta_o     (chk_meta)
  );

  assign chk_line.meta = chk_meta;

  // Correct lines in arrival order
  hf_corrector #(
      .Cfg   (Cfg),
      .meta_t(chk_meta_t)
  ) u_corrector (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .in_valid_i       (corr_in_valid),
      .in_ready_o       (corr_in_ready),
      .in_data_i        (corr_in.data),
      .in_check_i       ('0),
      .in_remainder_i   (corr_in.remainder),
      .in_layout_i      (corr_in.meta.meta.layout),
      .in_meta_i        (corr_in.meta),
      .out_valid_o      (corr_out_valid),
      .out_ready_i      (1'b1),
      .out_data_o       (corr_out.data),
      .out_uncorr_o     (corr_out.uncorr),
      .out_dev_count_o  (corr_out.dev_count),
      .out_failed_only_o(corr_out.failed_only),
      .out_meta_o       (corr_out.meta)
  );

  // Leave line matching and report the access done
  assign rctx_unmatch_valid_o = chk_valid;
  assign rctx_unmatch_id_o = chk_meta.slot;
  assign done_valid_o[0] = chk_valid && chk_meta.meta.kind == HF_KIND_HOST;
  assign done_entry_o[0] = chk_meta.meta.entry;
  assign done_host_o[0] = chk_meta.meta.host;

  // Track writes from issue to B
  hf_rdbuf_wrec #(
      .Cfg(Cfg)
  ) u_wrec (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .b_valid_i              (b_valid_i),
      .b_i                    (b_i),
      .b_ready_o              (b_ready_o),
      .wr_issue_valid_i       (wr_issue_valid_i),
      .wr_issue_ctx_i         (wr_issue_ctx_i),
      .wr_issue_meta_i        (wr_issue_meta_i),
      .wr_issue_line_i        (wr_issue_line_i),
      .wctx_unmatch_valid_o   (wctx_unmatch_valid_o),
      .wctx_unmatch_id_o      (wctx_unmatch_id_o),
      .wctx_bg_unmatch_valid_o(wctx_bg_unmatch_valid_o),
      .wctx_bg_unmatch_id_o   (wctx_bg_unmatch_id_o),
      .wctx_held_valid_o      (wctx_held_valid_o),
      .wctx_held_id_o         (wctx_held_id_o),
      .wctx_free_valid_o      (wctx_free_valid_o),
      .wctx_free_id_o         (wctx_free_id_o),
      .done_valid_o           (done_valid_o[1]),
      .done_entry_o           (done_entry_o[1]),
      .done_host_o            (done_host_o[1]),
      .cpl_valid_o            (cpl_valid),
      .cpl_host_o             (cpl_host),
      .cpl_o                  (cpl_data),
      .skip_valid_i           (skip_valid_i),
      .skip_i                 (skip_i),
      .skip_ready_o           (skip_ready_o),
      .bg_unlock_valid_i      (bg_unlock_valid_i),
      .bg_unlock_wctx_i       (bg_unlock_wctx_i),
      .bg_done_valid_o        (bg_done_valid_o),
      .bg_done_o              (bg_done_o),
      .wr_err_valid_o         (wr_err_valid_o),
      .wr_err_host_o          (wr_err_host_o)
  );

  // Release responses and merge reads
  hf_rdbuf_release #(
      .Cfg(Cfg)
  ) u_release (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .release_valid_i   (release_valid),
      .release_i         (order_head),
      .cpl_valid_i       (cpl_valid),
      .cpl_host_i        (cpl_host),
      .cpl_i             (cpl_data),
      .cpl_sent_valid_o  (cpl_sent_valid_o),
      .cpl_sent_host_o   (cpl_sent_host_o),
      .disc_valid_i      (disc_valid_i),
      .disc_i            (disc_i),
      .disc_ready_o      (disc_ready_o),
      .host_retire_i     (host_retire_i),
      .drop_valid_o      (drop_valid_o),
      .drop_entry_o      (drop_entry_o),
      .drop_host_o       (drop_host_o),
      .slot_re_o         (slot_re),
      .slot_raddr_o      (slot_raddr),
      .slot_rdata_i      (slot_rdata),
      .slot_state_i      (slot_state),
      .slot_failed_only_i(slot_failed_only),
      .sw_req_o          (sw_req_o),
      .sw_gnt_valid_i    (sw_gnt_valid_i),
      .sw_gnt_host_i     (sw_gnt_host_i),
      .sw_rsp_valid_o    (sw_rsp_valid_o),
      .sw_rsp_o          (sw_rsp_o),
      .rmw_valid_o       (rmw_valid_o),
      .rmw_o             (rmw_o),
      .rmw_failed_only_o (rmw_failed_only_o),
      .rmw_ready_i       (rmw_ready_i)
  );

  // Free the read context as its slot is read
  assign rctx_free_valid_o = slot_re;
  assign rctx_free_id_o = slot_raddr;

`ifndef SYNTHESIS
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
`endif

endmodule
