// Layout top of the in-order release

module hf_pnr_rdbuf_release
  import hf_pkg::*;
  import hf_rdbuf_pkg::*;
  import hf_pnr_pkg::*;
#(
    localparam hf_cfg_t Cfg = HF_PNR_CFG
) (
    input logic clk_i,
    input logic rst_ni,

    // Final slots in arrival order
    input logic   release_valid_i,
    input order_t release_i,

    // Host completions, and each one that leaves for its host
    input  logic                 cpl_valid_i,
    input  logic [HF_HOST_W-1:0] cpl_host_i,
    input  cpl_t                 cpl_i,
    output logic                 cpl_sent_valid_o,
    output logic [HF_HOST_W-1:0] cpl_sent_host_o,

    // Heads removed from the queues of retiring hosts
    input  logic                        disc_valid_i,
    input  hf_desc_t                    disc_i,
    output logic     [Cfg.NumHosts-1:0] disc_ready_o,
    input  logic     [Cfg.NumHosts-1:0] host_retire_i,

    // Entries of removed heads, freed at once
    output logic                  drop_valid_o,
    output logic [HF_ENTRY_W-1:0] drop_entry_o,
    output logic [ HF_HOST_W-1:0] drop_host_o,

    // Slot read port
    output logic                        slot_re_o,
    output logic        [HF_RCTX_W-1:0] slot_raddr_o,
    input  slot_word_t                  slot_rdata_i,
    input  hf_line_st_e                 slot_state_i,
    input  logic                        slot_failed_only_i,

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
    input  logic         rmw_ready_i
);

  hf_rdbuf_release #(
      .Cfg(Cfg)
  ) u_unit (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .release_valid_i   (release_valid_i),
      .release_i         (release_i),
      .cpl_valid_i       (cpl_valid_i),
      .cpl_host_i        (cpl_host_i),
      .cpl_i             (cpl_i),
      .cpl_sent_valid_o  (cpl_sent_valid_o),
      .cpl_sent_host_o   (cpl_sent_host_o),
      .disc_valid_i      (disc_valid_i),
      .disc_i            (disc_i),
      .disc_ready_o      (disc_ready_o),
      .host_retire_i     (host_retire_i),
      .drop_valid_o      (drop_valid_o),
      .drop_entry_o      (drop_entry_o),
      .drop_host_o       (drop_host_o),
      .slot_re_o         (slot_re_o),
      .slot_raddr_o      (slot_raddr_o),
      .slot_rdata_i      (slot_rdata_i),
      .slot_state_i      (slot_state_i),
      .slot_failed_only_i(slot_failed_only_i),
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

endmodule
