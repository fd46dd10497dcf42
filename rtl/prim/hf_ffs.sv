// Lowest set bit finder

module hf_ffs #(
    parameter int unsigned W = 8,
    localparam int unsigned IdxW = (W > 1) ? $clog2(W) : 1
) (
    input  logic [   W-1:0] in_i,
    output logic            valid_o,
    output logic [IdxW-1:0] idx_o,
    output logic [   W-1:0] onehot_o
);

  localparam int unsigned Levels = $clog2(W);
  localparam int unsigned Leaves = 1 << Levels;

  // Pad the input to a power of two
  logic [Leaves-1:0] leaf_valid;
  assign leaf_valid = Leaves'(in_i);

  // Reduce pairs of nodes, the lower half wins
  for (genvar level = 0; level <= Levels; level++) begin : gen_level
    localparam int unsigned Nodes = Leaves >> level;
    logic [Nodes-1:0]           node_valid;
    logic [Nodes-1:0][IdxW-1:0] node_idx;

    if (level == 0) begin : gen_leaf
      assign node_valid = leaf_valid;
      assign node_idx   = '0;
    end else begin : gen_node
      for (genvar node = 0; node < Nodes; node++) begin : gen_pair
        logic            low_valid;
        logic            high_valid;
        logic [IdxW-1:0] low_idx;
        logic [IdxW-1:0] high_idx;

        assign low_valid = gen_level[level-1].node_valid[2*node];
        assign high_valid = gen_level[level-1].node_valid[2*node+1];
        assign low_idx = gen_level[level-1].node_idx[2*node];
        assign high_idx = gen_level[level-1].node_idx[2*node+1];

        assign node_valid[node] = low_valid | high_valid;
        assign node_idx[node] = low_valid ? low_idx : (high_idx | IdxW'(1 << (level - 1)));
      end
    end
  end

  assign valid_o = gen_level[Levels].node_valid[0];
  assign idx_o   = gen_level[Levels].node_idx[0];

  // Mark every bit with a set bit below it by a parallel prefix OR
  for (genvar step = 0; step <= Levels; step++) begin : gen_prefix
    logic [W-1:0] below;

    if (step == 0) begin : gen_first
      assign below = W'({in_i, 1'b0});
    end else begin : gen_span
      localparam int unsigned Span = 1 << (step - 1);
      for (genvar bit_idx = 0; bit_idx < W; bit_idx++) begin : gen_bit
        if (bit_idx >= Span) begin : gen_merge
          assign below[bit_idx] = gen_prefix[step-1].below[bit_idx] |
                                  gen_prefix[step-1].below[bit_idx-Span];
        end else begin : gen_pass
          assign below[bit_idx] = gen_prefix[step-1].below[bit_idx];
        end
      end
    end
  end

  assign onehot_o = in_i & ~gen_prefix[Levels].below;

`ifndef SYNTHESIS
  initial begin
    assert (W >= 1)
    else $fatal(1, "hf_ffs needs W >= 1");
  end

  always_comb begin
    assert ($onehot0(onehot_o));
    assert (valid_o == (in_i != '0));
    assert (!valid_o || onehot_o[idx_o]);
  end
`endif

endmodule
