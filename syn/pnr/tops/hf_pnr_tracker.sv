// Layout top of the tracker

module hf_pnr_tracker
  import hf_pkg::*;
  import hf_pnr_pkg::*;
#(
    localparam hf_cfg_t Cfg = HF_PNR_CFG
) (
    input logic clk_i,
    input logic rst_ni,

    // Allocation offers, one bank per host each cycle
    output logic [Cfg.NumHosts-1:0]                 offer_valid_o,
    output logic [Cfg.NumHosts-1:0][HF_ENTRY_W-1:0] offer_entry_o,
    input  logic [Cfg.NumHosts-1:0]                 take_i,
    input  logic [Cfg.NumHosts-1:0][ HF_DATA_W-1:0] take_data_i,
    input  logic [Cfg.NumHosts-1:0][ HF_MASK_W-1:0] take_mask_i,

    // Write buffer reads, source 0 scheduler and source 1 merge
    input  logic [Cfg.NumSubch-1:0][          1:0]                 rd_req_i,
    input  logic [Cfg.NumSubch-1:0][          1:0][HF_ENTRY_W-1:0] rd_entry_i,
    output logic [Cfg.NumSubch-1:0][          1:0]                 rd_gnt_o,
    output logic [Cfg.NumSubch-1:0]                                rd_valid_o,
    output logic [Cfg.NumSubch-1:0]                                rd_src_o,
    output logic [Cfg.NumSubch-1:0][HF_DATA_W-1:0]                 rd_data_o,
    output logic [Cfg.NumSubch-1:0][HF_MASK_W-1:0]                 rd_mask_o,

    // Memory access complete, which frees the entry and marks the release snapshot
    input logic [Cfg.NumSubch-1:0][1:0]                 done_valid_i,
    input logic [Cfg.NumSubch-1:0][1:0][HF_ENTRY_W-1:0] done_entry_i,
    input logic [Cfg.NumSubch-1:0][1:0][ HF_HOST_W-1:0] done_host_i,

    // Descriptors removed unissued from the queue of a retiring host
    input logic [Cfg.NumSubch-1:0]                 drop_valid_i,
    input logic [Cfg.NumSubch-1:0][HF_ENTRY_W-1:0] drop_entry_i,
    input logic [Cfg.NumSubch-1:0][ HF_HOST_W-1:0] drop_host_i,

    // Release snapshot
    input  logic                    snap_start_i,
    input  logic [Cfg.NumHosts-1:0] snap_hosts_i,
    output logic                    snap_empty_o,
    output logic [Cfg.NumHosts-1:0] snap_holders_o
);

  hf_tracker #(
      .Cfg(Cfg)
  ) u_unit (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .offer_valid_o (offer_valid_o),
      .offer_entry_o (offer_entry_o),
      .take_i        (take_i),
      .take_data_i   (take_data_i),
      .take_mask_i   (take_mask_i),
      .rd_req_i      (rd_req_i),
      .rd_entry_i    (rd_entry_i),
      .rd_gnt_o      (rd_gnt_o),
      .rd_valid_o    (rd_valid_o),
      .rd_src_o      (rd_src_o),
      .rd_data_o     (rd_data_o),
      .rd_mask_o     (rd_mask_o),
      .done_valid_i  (done_valid_i),
      .done_entry_i  (done_entry_i),
      .done_host_i   (done_host_i),
      .drop_valid_i  (drop_valid_i),
      .drop_entry_i  (drop_entry_i),
      .drop_host_i   (drop_host_i),
      .snap_start_i  (snap_start_i),
      .snap_hosts_i  (snap_hosts_i),
      .snap_empty_o  (snap_empty_o),
      .snap_holders_o(snap_holders_o)
  );

endmodule
