// Release snapshot cover points

module hf_cover_snap
  import hf_pkg::*;
#(
    parameter hf_cfg_t Cfg = HF_CFG_DEFAULT,
    localparam int unsigned Entries = Cfg.TrkEntries
) (
    input logic                                         clk_i,
    input logic                                         rst_ni,
    input logic                                         snap_start_i,
    input logic [     Entries-1:0]                      member_i,
    input logic [     Entries-1:0]                      snap_i,
    input logic [Cfg.NumSubch-1:0][1:0]                 done_valid_i,
    input logic [Cfg.NumSubch-1:0][1:0][HF_ENTRY_W-1:0] done_entry_i
);

  localparam int unsigned EntryW = $clog2(Entries);

  logic write_done;
  logic read_done;

  // Match completions against the snapshot, lane 1 carries write responses
  always_comb begin
    write_done = 1'b0;
    read_done  = 1'b0;
    for (int unsigned s = 0; s < Cfg.NumSubch; s++) begin
      if (done_valid_i[s][1] && snap_i[done_entry_i[s][1][EntryW-1:0]]) write_done = 1'b1;
      if (done_valid_i[s][0] && snap_i[done_entry_i[s][0][EntryW-1:0]]) read_done = 1'b1;
    end
  end

  release_with_entries :
  cover property (@(posedge clk_i) disable iff (!rst_ni) snap_start_i && member_i != '0);
  release_write_in_flight :
  cover property (@(posedge clk_i) disable iff (!rst_ni) write_done);
  release_read_in_flight :
  cover property (@(posedge clk_i) disable iff (!rst_ni) read_done);

endmodule
