// Layout top of the host queues

module hf_pnr_sched_queues
  import hf_pkg::*;
  import hf_pnr_pkg::*;
#(
    localparam hf_cfg_t Cfg = HF_PNR_CFG
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic     [Cfg.NumHosts-1:0] push_i,
    input  hf_desc_t [Cfg.NumHosts-1:0] desc_i,
    output logic     [Cfg.NumHosts-1:0] ready_o,

    input  logic     [Cfg.NumHosts-1:0]      pop_i,
    output logic     [Cfg.NumHosts-1:0][1:0] front_valid_o,
    output hf_desc_t [Cfg.NumHosts-1:0][1:0] front_o,

    // Retiring hosts and heads removed without issue
    input  logic     [Cfg.NumHosts-1:0] retire_i,
    input  logic     [Cfg.NumHosts-1:0] drain_i,
    input  logic     [Cfg.NumHosts-1:0] hold_i,
    output logic     [Cfg.NumHosts-1:0] drop_o,
    output logic                        disc_valid_o,
    output hf_desc_t                    disc_o,
    input  logic     [Cfg.NumHosts-1:0] disc_ready_i
);

  hf_sched_queues #(
      .Cfg(Cfg)
  ) u_unit (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_i       (push_i),
      .desc_i       (desc_i),
      .ready_o      (ready_o),
      .pop_i        (pop_i),
      .front_valid_o(front_valid_o),
      .front_o      (front_o),
      .retire_i     (retire_i),
      .drain_i      (drain_i),
      .hold_i       (hold_i),
      .drop_o       (drop_o),
      .disc_valid_o (disc_valid_o),
      .disc_o       (disc_o),
      .disc_ready_i (disc_ready_i)
  );

endmodule
