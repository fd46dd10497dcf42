// Host slice

module hf_host
  import hf_pkg::*;
#(
    parameter hf_cfg_t Cfg = HF_CFG_DEFAULT,
    parameter type req_t = hf_host_req_t,
    parameter type rsp_t = hf_host_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Slice number, tied to a constant by the top
    input logic [HF_HOST_W-1:0] host_id_i,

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
    input logic                          enable_i,
    input hf_window_t [  HF_WINDOWS-1:0] window_i,
    input logic       [HF_TIMEOUT_W-1:0] timeout_prescale_i,
    input logic       [HF_TIMEOUT_W-1:0] timeout_ticks_i,
    input logic                          port_rst_req_i,
    input logic                          port_rst_drain_i,

    // Permission copy updates
    input logic                      perm_wr_valid_i,
    input logic [HF_PERM_ADDR_W-1:0] perm_wr_addr_i,
    input logic [HF_PERM_WORD_W-1:0] perm_wr_data_i,
    input logic [HF_PERM_WORD_W-1:0] perm_wr_mask_i,
    input logic                      revoke_valid_i,
    input logic [      HF_EXT_W-1:0] revoke_ext_i,

    // Tracker
    input  logic                  trk_offer_valid_i,
    input  logic [HF_ENTRY_W-1:0] trk_offer_entry_i,
    output logic                  trk_take_o,
    output logic [ HF_DATA_W-1:0] trk_take_data_o,
    output logic [ HF_MASK_W-1:0] trk_take_mask_o,

    // Subchannel queues
    input  logic     [Cfg.NumSubch-1:0] q_ready_i,
    output logic                        q_push_o,
    output logic     [  HF_SUBCH_W-1:0] q_subch_o,
    output hf_desc_t                    q_desc_o,

    // Response switch
    output logic        sw_open_o,
    input  logic        sw_match_i,
    input  logic        sw_rsp_valid_i,
    input  hf_int_rsp_t sw_rsp_i,

    // Firewall violations
    output logic     viol_valid_o,
    output hf_viol_t viol_o
);

  logic pipe_valid;
  hf_pipe_t pipe;
  logic pipe_ready;
  logic dec_valid;
  hf_pipe_t dec;
  logic dec_ready;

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

  logic retire;
  logic fw_busy;
  logic pipe_idle;
  logic rsp_back;

  assign pipe_idle = !dec_valid && !fw_busy;
  assign retire_o  = retire;

  hf_host_port #(
      .Cfg  (Cfg),
      .req_t(req_t),
      .rsp_t(rsp_t)
  ) u_port (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .req_valid_i       (req_valid_i),
      .req_i             (req_i),
      .req_credit_o      (req_credit_o),
      .rsp_valid_o       (rsp_valid_o),
      .rsp_o             (rsp_o),
      .rsp_credit_i      (rsp_credit_i),
      .fatal_o           (fatal_o),
      .port_rst_i        (port_rst_i),
      .port_rst_done_o   (port_rst_done_o),
      .port_rst_active_o (port_rst_active_o),
      .retire_o          (retire),
      .drain_o           (drain_o),
      .enable_i          (enable_i),
      .timeout_prescale_i(timeout_prescale_i),
      .timeout_ticks_i   (timeout_ticks_i),
      .port_rst_req_i    (port_rst_req_i),
      .port_rst_drain_i  (port_rst_drain_i),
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
      .sw_open_o         (sw_open_o),
      .sw_match_i        (sw_match_i),
      .sw_rsp_valid_i    (sw_rsp_valid_i),
      .sw_rsp_i          (sw_rsp_i),
      .rsp_back_o        (rsp_back)
  );

  hf_addr_decode #(
      .Cfg(Cfg)
  ) u_decode (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .window_i   (window_i),
      .in_valid_i (pipe_valid),
      .in_i       (pipe),
      .in_ready_o (pipe_ready),
      .out_valid_o(dec_valid),
      .out_o      (dec),
      .out_ready_i(dec_ready)
  );

  hf_firewall #(
      .Cfg(Cfg)
  ) u_firewall (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .host_id_i        (host_id_i),
      .in_valid_i       (dec_valid),
      .in_i             (dec),
      .in_ready_o       (dec_ready),
      .flush_i          (retire),
      .busy_o           (fw_busy),
      .perm_wr_valid_i  (perm_wr_valid_i),
      .perm_wr_addr_i   (perm_wr_addr_i),
      .perm_wr_data_i   (perm_wr_data_i),
      .perm_wr_mask_i   (perm_wr_mask_i),
      .revoke_valid_i   (revoke_valid_i),
      .revoke_ext_i     (revoke_ext_i),
      .chk_tag_o        (chk_tag),
      .chk_gen_i        (chk_gen),
      .chk_busy_i       (chk_busy),
      .rsp_back_i       (rsp_back),
      .rsp_open_i       (sw_open_o),
      .trk_offer_valid_i(trk_offer_valid_i),
      .trk_offer_entry_i(trk_offer_entry_i),
      .trk_take_o       (trk_take_o),
      .trk_take_data_o  (trk_take_data_o),
      .trk_take_mask_o  (trk_take_mask_o),
      .bind_valid_o     (bind_valid),
      .bind_tag_o       (bind_tag),
      .bind_gen_o       (bind_gen),
      .bind_entry_o     (bind_entry),
      .q_ready_i        (q_ready_i),
      .q_push_o         (q_push_o),
      .q_subch_o        (q_subch_o),
      .q_desc_o         (q_desc_o),
      .err_valid_o      (err_valid),
      .err_o            (err),
      .err_ready_i      (err_ready),
      .viol_valid_o     (viol_valid_o),
      .viol_o           (viol_o)
  );

endmodule
