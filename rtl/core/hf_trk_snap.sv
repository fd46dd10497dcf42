// Tracker release snapshot

module hf_trk_snap
  import hf_pkg::*;
#(
    parameter hf_cfg_t Cfg = HF_CFG_DEFAULT,
    localparam int unsigned Entries = Cfg.TrkEntries,
    localparam int unsigned HostW = (Cfg.NumHosts > 1) ? $clog2(Cfg.NumHosts) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Entry state of this cycle
    input logic [Entries-1:0]              entry_live_i,
    input logic [Entries-1:0]              entry_new_i,
    input logic [Entries-1:0]              entry_free_i,
    input logic [  HostW-1:0][Entries-1:0] entry_owner_i,

    // Memory access complete
    input logic [Cfg.NumSubch-1:0][1:0]                 done_valid_i,
    input logic [Cfg.NumSubch-1:0][1:0][HF_ENTRY_W-1:0] done_entry_i,

    // Snapshot control
    input  logic                    snap_start_i,
    input  logic [Cfg.NumHosts-1:0] snap_hosts_i,
    output logic                    snap_empty_o,
    output logic [Cfg.NumHosts-1:0] snap_holders_o
);

  localparam int unsigned NumHosts = Cfg.NumHosts;
  localparam int unsigned NumSubch = Cfg.NumSubch;
  localparam int unsigned EntryW = $clog2(Entries);

  logic [Entries-1:0] done_hit;
  logic [NumHosts-1:0][Entries-1:0] host_match;
  logic [Entries-1:0] chosen;
  logic [Entries-1:0] member;
  logic [Entries-1:0] done_d;
  logic [Entries-1:0] done_q;
  logic [Entries-1:0] snap_d;
  logic [Entries-1:0] snap_q;
  logic snap_empty_q;
  logic [NumHosts-1:0] holders_q;

  // Decode the done marks
  always_comb begin
    done_hit = '0;
    for (int unsigned s = 0; s < NumSubch; s++) begin
      for (int unsigned k = 0; k < 2; k++) begin
        if (done_valid_i[s][k]) done_hit[done_entry_i[s][k][EntryW-1:0]] = 1'b1;
      end
    end
  end

  // Select the live entries of the chosen hosts that are not done
  always_comb begin
    chosen = '0;
    for (int unsigned h = 0; h < NumHosts; h++) begin
      host_match[h] = '1;
      for (int unsigned k = 0; k < HostW; k++) begin
        host_match[h] = host_match[h] & (h[k] ? entry_owner_i[k] : ~entry_owner_i[k]);
      end
      if (snap_hosts_i[h]) chosen = chosen | host_match[h];
    end
  end

  assign member = entry_live_i & ~done_q & chosen;

  // Keep done marks until the entry is freed or taken again
  assign done_d = (done_q | done_hit) & ~entry_free_i & ~entry_new_i;

  assign snap_d = (snap_start_i ? member : snap_q) & ~done_hit & ~entry_free_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q       <= '0;
      snap_q       <= '0;
      snap_empty_q <= 1'b1;
    end else begin
      done_q       <= done_d;
      snap_q       <= snap_d;
      snap_empty_q <= snap_d == '0;
    end
  end

  assign snap_empty_o = snap_empty_q;

  // Name the hosts that still hold snapshot entries
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      holders_q <= '0;
    end else begin
      for (int unsigned h = 0; h < NumHosts; h++) holders_q[h] <= |(snap_d & host_match[h]);
    end
  end

  assign snap_holders_o = holders_q;

`ifndef SYNTHESIS
  a_snap_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (snap_q & ~entry_live_i) == '0);
  a_done_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (done_q & ~entry_live_i) == '0);
  a_holders_flag :
  assert property (@(posedge clk_i) disable iff (!rst_ni) snap_empty_o == (snap_holders_o == '0));
  a_snap_shrinks :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(
      snap_start_i
  ) |-> (snap_q & ~$past(
      snap_q
  )) == '0);
  a_empty_flag :
  assert property (@(posedge clk_i) disable iff (!rst_ni) snap_empty_o == (snap_q == '0));

  // An entry that was live for a snapshot host stays in until its access is
  // done or it is freed, so the release cannot end early
  a_member_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      snap_start_i && (member & ~done_hit & ~entry_free_i) != '0 |=> !snap_empty_o);
  a_snap_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !snap_start_i && (snap_q & ~done_hit & ~entry_free_i) != '0 |=> !snap_empty_o);

  for (genvar s = 0; s < NumSubch; s++) begin : gen_done_sva
    for (genvar k = 0; k < 2; k++) begin : gen_mark
      a_done_range :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       done_valid_i[s][k] |-> {1'b0, done_entry_i[s][k]} < (HF_ENTRY_W + 1)'(Entries));
      a_done_busy :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       done_valid_i[s][k] |-> entry_live_i[done_entry_i[s][k][EntryW-1:0]]);
    end
  end
`endif

endmodule
