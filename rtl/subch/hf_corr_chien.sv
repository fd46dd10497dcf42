// Chien search and Forney evaluation

module hf_corr_chien
  import hf_pkg::*;
  import hf_gf_pkg::*;
  import hf_corr_pkg::*;
#(
    parameter int unsigned IdW = 4
) (
    input logic clk_i,
    // Reset is both the flop reset and the assertion disable
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Every register holds while advance is low
    input logic advance_i,

    input  logic                        in_valid_i,
    output logic                        in_ready_o,
    input  loc_t                        in_lambda_i,
    input  eval_t                       in_omega_i,
    input  logic       [CORR_LEN_W-1:0] in_length_i,
    input  logic                        in_fail_i,
    input  hf_layout_t                  in_layout_i,
    input  logic       [       IdW-1:0] in_id_i,

    // Line whose last chunk is being placed, for the data read one cycle ahead
    output logic [IdW-1:0] next_id_o,

    // Search result, valid for one advancing cycle
    output logic                            res_valid_o,
    output logic       [     HF_DATA_W-1:0] res_error_o,
    output logic       [CORR_POSITIONS-1:0] res_changed_o,
    output logic                            res_fail_o,
    output hf_layout_t                      res_layout_o,
    output logic       [           IdW-1:0] res_id_o
);

  localparam int unsigned ChunkW = $clog2(CORR_CHUNKS);
  localparam logic [ChunkW-1:0] LastChunk = ChunkW'(CORR_CHUNKS - 1);
  localparam int unsigned RootW = $clog2(CORR_POSITIONS + 1);
  localparam int unsigned LaneRootW = $clog2(CORR_LANES + 1);
  localparam int unsigned DataBytes = HF_DATA_W / GF_W;

  typedef struct packed {
    logic [CORR_LEN_W-1:0] length;
    logic                  fail;
    hf_layout_t            layout;
    logic [IdW-1:0]        id;
  } info_t;

  // Evaluation registers
  logic eval_q;
  logic [ChunkW-1:0] chunk_q;
  loc_t lambda_terms_q;
  eval_t omega_terms_q;
  info_t info_q;

  // Lane results
  logic load;
  gf_t [CORR_LANES-1:0] lane_even;
  gf_t [CORR_LANES-1:0] lane_odd;
  gf_t [CORR_LANES-1:0] lane_omega;

  logic p1_valid_q;
  logic [ChunkW-1:0] p1_chunk_q;
  logic [CORR_LANES-1:0] p1_root_q;
  gf_t [CORR_LANES-1:0] p1_odd_q;
  gf_t [CORR_LANES-1:0] p1_omega_q;
  info_t p1_info_q;

  logic p2_valid_q;
  logic [ChunkW-1:0] p2_chunk_q;
  logic [CORR_LANES-1:0] p2_root_q;
  gf_t [CORR_LANES-1:0] p2_inverse_q;
  gf_t [CORR_LANES-1:0] p2_omega_q;
  info_t p2_info_q;

  // Placement
  gf_t [CORR_LANES-1:0] lane_value;
  logic [CORR_LANES-1:0] lane_changed;
  logic [LaneRootW-1:0] lane_roots;
  gf_t [DataBytes-1:0] error_q;
  logic [CORR_POSITIONS-1:0] changed_q;
  logic [RootW-1:0] roots_q;
  logic [RootW-1:0] roots_d;
  logic res_valid_q;
  logic res_fail_q;
  hf_layout_t res_layout_q;
  logic [IdW-1:0] res_id_q;

  // Load a line while the previous one evaluates its last chunk
  assign in_ready_o = advance_i && (!eval_q || chunk_q == LastChunk);
  assign load = in_valid_i && in_ready_o;

  // Evaluate lambda and omega at 20 positions
  for (genvar p = 0; p < CORR_LANES; p++) begin : g_lane
    always_comb begin
      lane_even[p]  = '0;
      lane_odd[p]   = '0;
      lane_omega[p] = '0;
      for (int unsigned j = 0; j < CORR_LOC_TERMS; j++) begin
        if (j % 2 == 0) lane_even[p] ^= gf_mul_flat(lambda_terms_q[j], gf_alpha(j * p));
        else lane_odd[p] ^= gf_mul_flat(lambda_terms_q[j], gf_alpha(j * p));
      end
      for (int unsigned j = 0; j < CORR_EVAL_TERMS; j++) begin
        lane_omega[p] ^= gf_mul_flat(omega_terms_q[j], gf_alpha(j * p));
      end
    end
  end

  // Step the terms to the next chunk, or load them at the first position
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eval_q  <= 1'b0;
      chunk_q <= '0;
    end else if (advance_i) begin
      if (load) begin
        eval_q  <= 1'b1;
        chunk_q <= '0;
      end else if (eval_q) begin
        eval_q  <= chunk_q != LastChunk;
        chunk_q <= chunk_q + ChunkW'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      if (load) begin
        for (int unsigned j = 0; j < CORR_LOC_TERMS; j++) begin
          lambda_terms_q[j] <= gf_mul_flat(in_lambda_i[j], gf_alpha(j * CORR_FIRST_EXP));
        end
        for (int unsigned j = 0; j < CORR_EVAL_TERMS; j++) begin
          omega_terms_q[j] <= gf_mul_flat(in_omega_i[j], gf_alpha(j * CORR_FIRST_EXP));
        end
        info_q <= '{length: in_length_i, fail: in_fail_i, layout: in_layout_i, id: in_id_i};
      end else if (eval_q) begin
        for (int unsigned j = 0; j < CORR_LOC_TERMS; j++) begin
          lambda_terms_q[j] <= gf_mul_flat(lambda_terms_q[j], gf_alpha(j * CORR_LANES));
        end
        for (int unsigned j = 0; j < CORR_EVAL_TERMS; j++) begin
          omega_terms_q[j] <= gf_mul_flat(omega_terms_q[j], gf_alpha(j * CORR_LANES));
        end
      end
    end
  end

  // Register roots and values
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_valid_q  <= 1'b0;
      p2_valid_q  <= 1'b0;
      res_valid_q <= 1'b0;
    end else if (advance_i) begin
      p1_valid_q  <= eval_q;
      p2_valid_q  <= p1_valid_q;
      res_valid_q <= p2_valid_q && p2_chunk_q == LastChunk;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      p1_chunk_q <= chunk_q;
      p1_info_q  <= info_q;
      for (int unsigned p = 0; p < CORR_LANES; p++) begin
        p1_root_q[p] <= lane_even[p] == lane_odd[p];
      end
      p1_odd_q   <= lane_odd;
      p1_omega_q <= lane_omega;
    end
  end

  // Invert the odd part through the table
  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      p2_chunk_q <= p1_chunk_q;
      p2_info_q  <= p1_info_q;
      p2_root_q  <= p1_root_q;
      p2_omega_q <= p1_omega_q;
      for (int unsigned p = 0; p < CORR_LANES; p++) p2_inverse_q[p] <= GF_INV[p1_odd_q[p]];
    end
  end

  // Error value omega / lambda_odd at every root
  always_comb begin
    lane_roots = '0;
    for (int unsigned p = 0; p < CORR_LANES; p++) begin
      lane_value[p]   = p2_root_q[p] ? gf_mul_flat(p2_omega_q[p], p2_inverse_q[p]) : '0;
      lane_changed[p] = p2_root_q[p] && p2_omega_q[p] != '0;
      lane_roots += LaneRootW'(p2_root_q[p]);
    end
  end

  assign roots_d = ((p2_chunk_q == '0) ? '0 : roots_q) + RootW'(lane_roots);

  // Place the chunk, every position is written once a line
  always_ff @(posedge clk_i) begin
    if (advance_i && p2_valid_q) begin
      roots_q <= roots_d;
      for (int unsigned c = 0; c < CORR_CHUNKS; c++) begin
        if (p2_chunk_q == ChunkW'(c)) begin
          for (int unsigned p = 0; p < CORR_LANES; p++) begin
            changed_q[c*CORR_LANES+p] <= lane_changed[p];
            if (c * CORR_LANES + p < DataBytes) error_q[c*CORR_LANES+p] <= lane_value[p];
          end
        end
      end
      if (p2_chunk_q == LastChunk) begin
        res_fail_q   <= p2_info_q.fail || roots_d != RootW'(p2_info_q.length);
        res_layout_q <= p2_info_q.layout;
        res_id_q     <= p2_info_q.id;
      end
    end
  end

  assign next_id_o = p2_info_q.id;
  assign res_valid_o = res_valid_q;
  assign res_error_o = error_q;
  assign res_changed_o = changed_q;
  assign res_fail_o = res_fail_q;
  assign res_layout_o = res_layout_q;
  assign res_id_o = res_id_q;

`ifndef SYNTHESIS
  a_ctrl_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({advance_i, in_valid_i}));
  // Chunks of a line pass the placement stage in order
  logic [ChunkW-1:0] expect_chunk_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) expect_chunk_q <= '0;
    else if (advance_i && p2_valid_q) expect_chunk_q <= p2_chunk_q + ChunkW'(1);
  end

  a_chunk_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   p2_valid_q |-> p2_chunk_q == expect_chunk_q);
  a_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !advance_i |=> $stable(
      res_valid_q
  ) && $stable(
      chunk_q
  ) && $stable(
      eval_q
  ));
  a_result_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   res_valid_o && advance_i |=> !res_valid_o);
`endif

endmodule
