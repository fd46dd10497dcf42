// Layout top of the AXI issue stage

module hf_pnr_sched_issue
  import hf_pkg::*;
  import hf_pnr_pkg::*;
#(
    localparam hf_cfg_t Cfg = HF_PNR_CFG
) (
    input logic clk_i,
    input logic rst_ni,

    // Space taken by the check stage
    input  logic use_ar_i,
    input  logic use_wq_i,
    output logic ar_ok_o,
    output logic wq_ok_o,

    // Issue stage
    input logic                       c_read_i,
    input logic                       c_write_i,
    input logic                       c_rmw_i,
    input hf_desc_t                   c_desc_i,
    input logic       [HF_RCTX_W-1:0] c_rctx_i,
    input logic       [HF_WCTX_W-1:0] c_wctx_i,
    input hf_layout_t                 c_layout_i,

    // Write-backs
    input  logic                           wbk_take_i,
    input  hf_wbk_t                        wbk_i,
    output logic                           wbk_room_o,
    output logic       [    HF_WCTX_W-1:0] wbk_wctx_o,
    input  logic       [HF_SUB_LINE_W-1:0] wbk_line_i,
    input  hf_layout_t                     wbk_layout_i,

    // Write buffer reads
    output logic                  wb_rd_req_o,
    output logic [HF_ENTRY_W-1:0] wb_rd_entry_o,
    input  logic                  wb_rd_gnt_i,
    input  logic                  wb_rd_valid_i,
    input  logic [ HF_DATA_W-1:0] wb_rd_data_i,

    // AXI commands and write data
    output logic       ar_valid_o,
    output hf_axi_ax_t ar_o,
    input  logic       ar_ready_i,
    output logic       aw_valid_o,
    output hf_axi_ax_t aw_o,
    input  logic       aw_ready_i,
    output logic       w_valid_o,
    output hf_axi_w_t  w_o,
    input  logic       w_ready_i,

    // Error injection, with enable and subchannel already folded into inj_hit_i
    input  logic    inj_hit_i,
    input  hf_inj_t inj_i,
    output logic    inj_fired_o
);

  hf_sched_issue #(
      .Cfg(Cfg)
  ) u_unit (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .use_ar_i     (use_ar_i),
      .use_wq_i     (use_wq_i),
      .ar_ok_o      (ar_ok_o),
      .wq_ok_o      (wq_ok_o),
      .c_read_i     (c_read_i),
      .c_write_i    (c_write_i),
      .c_rmw_i      (c_rmw_i),
      .c_desc_i     (c_desc_i),
      .c_rctx_i     (c_rctx_i),
      .c_wctx_i     (c_wctx_i),
      .c_layout_i   (c_layout_i),
      .wbk_take_i   (wbk_take_i),
      .wbk_i        (wbk_i),
      .wbk_room_o   (wbk_room_o),
      .wbk_wctx_o   (wbk_wctx_o),
      .wbk_line_i   (wbk_line_i),
      .wbk_layout_i (wbk_layout_i),
      .wb_rd_req_o  (wb_rd_req_o),
      .wb_rd_entry_o(wb_rd_entry_o),
      .wb_rd_gnt_i  (wb_rd_gnt_i),
      .wb_rd_valid_i(wb_rd_valid_i),
      .wb_rd_data_i (wb_rd_data_i),
      .ar_valid_o   (ar_valid_o),
      .ar_o         (ar_o),
      .ar_ready_i   (ar_ready_i),
      .aw_valid_o   (aw_valid_o),
      .aw_o         (aw_o),
      .aw_ready_i   (aw_ready_i),
      .w_valid_o    (w_valid_o),
      .w_o          (w_o),
      .w_ready_i    (w_ready_i),
      .inj_hit_i    (inj_hit_i),
      .inj_i        (inj_i),
      .inj_fired_o  (inj_fired_o)
  );

endmodule
