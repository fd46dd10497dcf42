// Layout top of the merge

module hf_pnr_rmw
  import hf_pkg::*;
  import hf_pnr_pkg::*;
#(
    localparam hf_cfg_t Cfg = HF_PNR_CFG
) (
    input logic clk_i,
    input logic rst_ni,

    // Old lines from the return buffer
    input  logic         in_valid_i,
    input  hf_rmw_item_t in_i,
    input  logic         in_failed_only_i,
    output logic         in_ready_o,

    // Write buffer reads
    output logic                  wb_rd_req_o,
    output logic [HF_ENTRY_W-1:0] wb_rd_entry_o,
    input  logic                  wb_rd_gnt_i,
    input  logic                  wb_rd_valid_i,
    input  logic [ HF_DATA_W-1:0] wb_rd_data_i,
    input  logic [ HF_MASK_W-1:0] wb_rd_mask_i,

    // Merged write-backs to the scheduler
    output logic    wbk_valid_o,
    output hf_wbk_t wbk_o,
    input  logic    wbk_ready_i,

    // Background sequences that need no write-back
    output logic        skip_valid_o,
    output hf_bg_done_t skip_o,
    input  logic        skip_ready_i
);

  hf_rmw #(
      .Cfg(Cfg)
  ) u_unit (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .in_valid_i      (in_valid_i),
      .in_i            (in_i),
      .in_failed_only_i(in_failed_only_i),
      .in_ready_o      (in_ready_o),
      .wb_rd_req_o     (wb_rd_req_o),
      .wb_rd_entry_o   (wb_rd_entry_o),
      .wb_rd_gnt_i     (wb_rd_gnt_i),
      .wb_rd_valid_i   (wb_rd_valid_i),
      .wb_rd_data_i    (wb_rd_data_i),
      .wb_rd_mask_i    (wb_rd_mask_i),
      .wbk_valid_o     (wbk_valid_o),
      .wbk_o           (wbk_o),
      .wbk_ready_i     (wbk_ready_i),
      .skip_valid_o    (skip_valid_o),
      .skip_o          (skip_o),
      .skip_ready_i    (skip_ready_i)
  );

endmodule
