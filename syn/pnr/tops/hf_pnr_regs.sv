// Layout top of the register block

module hf_pnr_regs
  import hf_pkg::*;
  import hf_regs_pkg::*;
  import hf_pnr_pkg::*;
#(
    localparam hf_cfg_t Cfg = HF_PNR_CFG,
    localparam int unsigned EvqCountW = 7,
    localparam int unsigned PoisonCountW = 9,
    localparam int unsigned StatIdxW = 9
) (
    input logic clk_i,
    input logic rst_ni,

    // APB
    input  logic                     psel_i,
    input  logic                     penable_i,
    input  logic                     pwrite_i,
    input  logic [HF_APB_ADDR_W-1:0] paddr_i,
    input  logic [HF_APB_DATA_W-1:0] pwdata_i,
    output logic [HF_APB_DATA_W-1:0] prdata_o,
    output logic                     pready_o,
    output logic                     pslverr_o,

    // Active settings
    output hf_rt_cfg_t rt_cfg_o,
    input  logic       inj_fired_i,

    // Host ports
    input logic [Cfg.NumHosts-1:0] host_fatal_i,
    input logic [Cfg.NumHosts-1:0] host_rst_active_i,
    input logic [Cfg.NumHosts-1:0] host_rst_done_i,

    // Extent manager
    output logic           ext_cmd_valid_o,
    output hf_ext_cmd_t    ext_cmd_o,
    input  hf_ext_status_t ext_status_i,

    // Event queue
    input  logic                      evq_valid_i,
    input  hf_event_t                 evq_head_i,
    input  logic                      evq_overflow_i,
    input  logic      [EvqCountW-1:0] evq_count_i,
    output logic                      evq_pop_o,

    // Poison list
    input logic [PoisonCountW-1:0] poison_count_i,
    input logic                    poison_full_i,

    // Correction records
    input logic         [Cfg.NumSubch-1:0] corr_valid_i,
    input hf_corr_rec_t [Cfg.NumSubch-1:0] corr_rec_i,

    // Rank state and sparing
    input hf_rank_state_t [Cfg.NumSubch-1:0][HF_RANKS-1:0] rank_i,
    input logic           [Cfg.NumSubch-1:0][HF_RANKS-1:0] spare_busy_i,
    input logic           [Cfg.NumSubch-1:0][HF_RANKS-1:0] spare_stopped_i,

    // Scrubber status
    input logic [Cfg.NumSubch-1:0][HF_SUB_LINE_W-1:0] scrub_patrol_i,
    input logic [Cfg.NumSubch-1:0][HF_APB_DATA_W-1:0] scrub_done_i,
    input logic [Cfg.NumSubch-1:0][HF_APB_DATA_W-1:0] scrub_written_i,
    input logic [Cfg.NumSubch-1:0][HF_APB_DATA_W-1:0] scrub_err_i,
    input logic [Cfg.NumSubch-1:0][HF_APB_DATA_W-1:0] scrub_drop_i,

    // Indirect reads of counters and the poison list
    output logic                     stat_rd_o,
    output logic [              1:0] stat_sel_o,
    output logic [     StatIdxW-1:0] stat_idx_o,
    input  logic [HF_APB_DATA_W-1:0] stat_data_i
);

  hf_regs #(
      .Cfg(Cfg)
  ) u_unit (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .psel_i           (psel_i),
      .penable_i        (penable_i),
      .pwrite_i         (pwrite_i),
      .paddr_i          (paddr_i),
      .pwdata_i         (pwdata_i),
      .prdata_o         (prdata_o),
      .pready_o         (pready_o),
      .pslverr_o        (pslverr_o),
      .rt_cfg_o         (rt_cfg_o),
      .inj_fired_i      (inj_fired_i),
      .host_fatal_i     (host_fatal_i),
      .host_rst_active_i(host_rst_active_i),
      .host_rst_done_i  (host_rst_done_i),
      .ext_cmd_valid_o  (ext_cmd_valid_o),
      .ext_cmd_o        (ext_cmd_o),
      .ext_status_i     (ext_status_i),
      .evq_valid_i      (evq_valid_i),
      .evq_head_i       (evq_head_i),
      .evq_overflow_i   (evq_overflow_i),
      .evq_count_i      (evq_count_i),
      .evq_pop_o        (evq_pop_o),
      .poison_count_i   (poison_count_i),
      .poison_full_i    (poison_full_i),
      .corr_valid_i     (corr_valid_i),
      .corr_rec_i       (corr_rec_i),
      .rank_i           (rank_i),
      .spare_busy_i     (spare_busy_i),
      .spare_stopped_i  (spare_stopped_i),
      .scrub_patrol_i   (scrub_patrol_i),
      .scrub_done_i     (scrub_done_i),
      .scrub_written_i  (scrub_written_i),
      .scrub_err_i      (scrub_err_i),
      .scrub_drop_i     (scrub_drop_i),
      .stat_rd_o        (stat_rd_o),
      .stat_sel_o       (stat_sel_o),
      .stat_idx_o       (stat_idx_o),
      .stat_data_i      (stat_data_i)
  );

endmodule
