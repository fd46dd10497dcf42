// RS(80,64) corrector

module hf_corrector
  import hf_pkg::*;
  import hf_gf_pkg::*;
  import hf_corr_pkg::*;
#(
    // Kept for a uniform unit interface, no size of this unit depends on it
    /* verilator lint_off UNUSEDPARAM */
    parameter hf_cfg_t Cfg = HF_CFG_DEFAULT,
    /* verilator lint_on UNUSEDPARAM */
    parameter type meta_t = logic
) (
    input logic clk_i,
    // Reset is both the flop reset and the assertion disable
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Lines from the fast check whose remainder is neither zero nor the poison marking
    input  logic                        in_valid_i,
    output logic                        in_ready_o,
    input  logic       [ HF_DATA_W-1:0] in_data_i,
    // Only data bytes are returned, so the check bytes are not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic       [HF_CHECK_W-1:0] in_check_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [HF_CHECK_W-1:0] in_remainder_i,
    input  hf_layout_t                  in_layout_i,
    input  meta_t                       in_meta_i,

    // Decoded lines, in input order
    output logic                                     out_valid_o,
    input  logic                                     out_ready_i,
    output logic  [ HF_DATA_W-1:0]                   out_data_o,
    output logic                                     out_uncorr_o,
    output logic  [HF_DEVICES-1:0][HF_DEV_CNT_W-1:0] out_dev_count_o,
    output logic                                     out_failed_only_o,
    output meta_t                                    out_meta_o
);

  localparam int unsigned Lines = 16;
  localparam int unsigned IdW = $clog2(Lines);
  localparam int unsigned LineCountW = $clog2(Lines + 1);
  localparam int unsigned QueueDepth = 2;
  localparam int unsigned Units = 4;
  localparam int unsigned UnitW = $clog2(Units);
  localparam int unsigned MetaW = $bits(meta_t);

  typedef struct packed {
    meta_t                meta;
    logic [HF_DATA_W-1:0] data;
  } line_t;

  // Line store
  logic accept;
  logic release_line;
  logic [IdW-1:0] alloc_id_q;
  logic [LineCountW-1:0] lines_q;
  logic syn_ready;
  line_t line_wdata;
  line_t line_rdata;
  logic line_re;
  logic [IdW-1:0] line_raddr;

  // Syndromes and locator units
  logic syn_valid;
  logic syn_pop;
  syn_t syn;
  hf_layout_t syn_layout;
  logic [IdW-1:0] syn_id;
  logic [UnitW-1:0] issue_unit_q;
  logic [UnitW-1:0] collect_unit_q;
  logic [Units-1:0] unit_load;
  logic [Units-1:0] unit_idle;
  logic [Units-1:0] unit_done;
  logic [Units-1:0] unit_take;
  loc_t [Units-1:0] unit_lambda;
  logic [Units-1:0][CORR_LEN_W-1:0] unit_length;
  logic [Units-1:0] unit_fail;
  syn_t [Units-1:0] unit_syn;
  hf_layout_t [Units-1:0] unit_layout;
  logic [Units-1:0][IdW-1:0] unit_id;

  // Evaluator
  logic omega_in_valid;
  logic omega_in_ready;
  logic omega_valid;
  logic omega_ready;
  loc_t omega_lambda;
  eval_t omega;
  logic [CORR_LEN_W-1:0] omega_length;
  logic omega_fail;
  hf_layout_t omega_layout;
  logic [IdW-1:0] omega_id;

  // Search and output
  logic advance;
  logic [IdW-1:0] search_next_id;
  logic res_valid;
  logic [HF_DATA_W-1:0] res_error;
  logic [CORR_POSITIONS-1:0] res_changed;
  logic res_fail;
  hf_layout_t res_layout;
  logic [IdW-1:0] res_id;
  logic [CORR_GROUPS-1:0][HF_DEV_CNT_W-1:0] group_count;
  logic [CORR_GROUPS-1:0] erased_group;
  logic [HF_DEV_W-1:0] erased_index;
  logic res_erased;
  logic outside_erased;
  logic [HF_DEVICES-1:0][HF_DEV_CNT_W-1:0] dev_count_d;

  logic out_valid_q;
  logic [HF_DATA_W-1:0] out_data_q;
  logic out_uncorr_q;
  logic [HF_DEVICES-1:0][HF_DEV_CNT_W-1:0] out_dev_count_q;
  logic out_failed_only_q;
  meta_t out_meta_q;

  // Take a line when the store and the queue both have room
  assign in_ready_o = syn_ready && lines_q != LineCountW'(Lines);
  assign accept = in_valid_i && in_ready_o;
  assign release_line = out_valid_o && out_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_id_q <= '0;
      lines_q    <= '0;
    end else begin
      if (accept) alloc_id_q <= alloc_id_q + IdW'(1);
      lines_q <= lines_q + LineCountW'(accept) - LineCountW'(release_line);
    end
  end

  assign line_wdata.meta = in_meta_i;
  assign line_wdata.data = in_data_i;

  hf_ram_1r1w #(
      .Depth(Lines),
      .Width(MetaW + HF_DATA_W)
  ) u_lines (
      .clk_i  (clk_i),
      .we_i   (accept),
      .waddr_i(alloc_id_q),
      .wdata_i(line_wdata),
      .wmask_i('1),
      .re_i   (line_re),
      .raddr_i(line_raddr),
      .rdata_o(line_rdata)
  );

  // Queue the remainder and form the syndromes
  hf_corr_syn #(
      .Depth(QueueDepth),
      .IdW  (IdW)
  ) u_syn (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .in_valid_i    (accept),
      .in_ready_o    (syn_ready),
      .in_remainder_i(in_remainder_i),
      .in_layout_i   (in_layout_i),
      .in_id_i       (alloc_id_q),
      .out_valid_o   (syn_valid),
      .out_ready_i   (unit_idle[issue_unit_q]),
      .out_syn_o     (syn),
      .out_layout_o  (syn_layout),
      .out_id_o      (syn_id)
  );

  // Hand lines to the locator units in turn and collect them in the same turn
  assign syn_pop = syn_valid && unit_idle[issue_unit_q];
  assign omega_in_valid = unit_done[collect_unit_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_unit_q   <= '0;
      collect_unit_q <= '0;
    end else begin
      if (syn_pop) issue_unit_q <= issue_unit_q + UnitW'(1);
      if (omega_in_valid && omega_in_ready) collect_unit_q <= collect_unit_q + UnitW'(1);
    end
  end

  for (genvar u = 0; u < Units; u++) begin : g_unit
    assign unit_load[u] = syn_pop && issue_unit_q == UnitW'(u);
    assign unit_take[u] = omega_in_ready && collect_unit_q == UnitW'(u) && unit_done[u];

    hf_corr_bm #(
        .IdW(IdW)
    ) u_bm (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .load_i       (unit_load[u]),
        .idle_o       (unit_idle[u]),
        .load_syn_i   (syn),
        .load_layout_i(syn_layout),
        .load_id_i    (syn_id),
        .done_o       (unit_done[u]),
        .take_i       (unit_take[u]),
        .out_lambda_o (unit_lambda[u]),
        .out_length_o (unit_length[u]),
        .out_fail_o   (unit_fail[u]),
        .out_syn_o    (unit_syn[u]),
        .out_layout_o (unit_layout[u]),
        .out_id_o     (unit_id[u])
    );
  end

  // Form the error evaluator
  hf_corr_omega #(
      .IdW(IdW)
  ) u_omega (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .in_valid_i  (omega_in_valid),
      .in_ready_o  (omega_in_ready),
      .in_lambda_i (unit_lambda[collect_unit_q]),
      .in_length_i (unit_length[collect_unit_q]),
      .in_fail_i   (unit_fail[collect_unit_q]),
      .in_syn_i    (unit_syn[collect_unit_q]),
      .in_layout_i (unit_layout[collect_unit_q]),
      .in_id_i     (unit_id[collect_unit_q]),
      .out_valid_o (omega_valid),
      .out_ready_i (omega_ready),
      .out_lambda_o(omega_lambda),
      .out_omega_o (omega),
      .out_length_o(omega_length),
      .out_fail_o  (omega_fail),
      .out_layout_o(omega_layout),
      .out_id_o    (omega_id)
  );

  // Search the 80 positions, stalled as a whole by the output
  assign advance = !out_valid_q || out_ready_i;

  hf_corr_chien #(
      .IdW(IdW)
  ) u_chien (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .advance_i    (advance),
      .in_valid_i   (omega_valid),
      .in_ready_o   (omega_ready),
      .in_lambda_i  (omega_lambda),
      .in_omega_i   (omega),
      .in_length_i  (omega_length),
      .in_fail_i    (omega_fail),
      .in_layout_i  (omega_layout),
      .in_id_i      (omega_id),
      .next_id_o    (search_next_id),
      .res_valid_o  (res_valid),
      .res_error_o  (res_error),
      .res_changed_o(res_changed),
      .res_fail_o   (res_fail),
      .res_layout_o (res_layout),
      .res_id_o     (res_id)
  );

  // Read the line one cycle ahead of its result, again while the output stalls
  assign line_re = 1'b1;
  assign line_raddr = (res_valid && !advance) ? res_id : search_next_id;

  // Count changed symbols per group and move them to physical devices
  always_comb begin
    for (int unsigned g = 0; g < CORR_GROUPS; g++) begin
      group_count[g] = '0;
      for (int unsigned b = 0; b < CORR_GROUP_BYTES; b++) begin
        group_count[g] += HF_DEV_CNT_W'(res_changed[g*CORR_GROUP_BYTES+b]);
      end
    end
  end

  assign res_erased = res_layout.mode != HF_LAYOUT_NORMAL;
  assign erased_index = (res_layout.mode == HF_LAYOUT_SPARED) ?
                        HF_DEV_W'(CORR_ERASED_GROUP_SPARED) : res_layout.dev;

  always_comb begin
    for (int unsigned g = 0; g < CORR_GROUPS; g++) begin
      erased_group[g] = res_erased && erased_index == HF_DEV_W'(g);
    end
  end

  always_comb begin
    outside_erased = 1'b0;
    for (int unsigned g = 0; g < CORR_GROUPS; g++) begin
      if (!erased_group[g] && group_count[g] != '0) outside_erased = 1'b1;
    end
  end

  // Spared lines keep their group f on device 9 and do not store group 9
  always_comb begin
    dev_count_d = group_count;
    if (res_layout.mode == HF_LAYOUT_SPARED) begin
      dev_count_d[CORR_ERASED_GROUP_SPARED] = '0;
      for (int unsigned g = 0; g < CORR_ERASED_GROUP_SPARED; g++) begin
        if (res_layout.dev == HF_DEV_W'(g)) begin
          dev_count_d[CORR_ERASED_GROUP_SPARED] = group_count[g];
          dev_count_d[g] = '0;
        end
      end
    end
  end

  // Apply the errors or hand the line back as received
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) out_valid_q <= 1'b0;
    else if (advance) out_valid_q <= res_valid;
  end

  always_ff @(posedge clk_i) begin
    if (advance && res_valid) begin
      out_data_q        <= res_fail ? line_rdata.data : line_rdata.data ^ res_error;
      out_uncorr_q      <= res_fail;
      out_dev_count_q   <= res_fail ? '0 : dev_count_d;
      out_failed_only_q <= !res_fail && res_erased && !outside_erased && res_changed != '0;
      out_meta_q        <= line_rdata.meta;
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_data_o = out_data_q;
  assign out_uncorr_o = out_uncorr_q;
  assign out_dev_count_o = out_dev_count_q;
  assign out_failed_only_o = out_failed_only_q;
  assign out_meta_o = out_meta_q;

`ifndef SYNTHESIS
  // Line identifiers seen at the output, kept for the order check
  logic [IdW-1:0] release_id_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) release_id_q <= '0;
    else if (advance && res_valid) release_id_q <= release_id_q + IdW'(1);
  end

  a_ctrl_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({in_valid_i, out_ready_i}));
  a_in_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> !$isunknown(
      {in_remainder_i, in_layout_i}
  ));
  a_out_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> !$isunknown(
      {out_uncorr_o, out_dev_count_o, out_failed_only_o}
  ));
  a_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_data_o
  ) && $stable(
      out_uncorr_o
  ) && $stable(
      out_dev_count_o
  ) && $stable(
      out_failed_only_o
  ) && $stable(
      out_meta_o
  ));
  a_lines_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(lines_q) <= Lines);
  a_syn_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |-> syn_ready);
  // Results leave in the order the lines came in
  a_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   advance && res_valid |-> res_id == release_id_q);
  a_uncorr_counts :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   out_valid_o && out_uncorr_o |-> out_dev_count_o == '0 && !out_failed_only_o);
  // An unstalled line leaves within 48 cycles
  a_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   accept && lines_q == '0 |-> ##[1:48] out_valid_o);
`endif

endmodule
