// Read-modify-write merge

module hf_rmw
  import hf_pkg::*;
#(
    // Kept for a uniform unit interface, no size of this unit depends on it
    /* verilator lint_off UNUSEDPARAM */
    parameter hf_cfg_t Cfg = HF_CFG_DEFAULT
    /* verilator lint_on UNUSEDPARAM */
) (
    input logic clk_i,
    // Reset is both the flop reset and the assertion disable
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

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

  // Write buffer data returns two cycles after the grant
  localparam int unsigned ReadLatency = 2;
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam int unsigned FlightW = $clog2(ReadLatency + 1);

  // Item waiting for the write buffer data
  typedef struct packed {
    logic                 use_wb;
    logic [HF_WCTX_W-1:0] wctx;
    logic                 poison;
    logic [HF_DATA_W-1:0] data;
  } flight_t;

  // Request stage
  logic req_valid_q;
  hf_rmw_item_t req_item_q;
  logic req_failed_only_q;
  logic req_bg;
  logic req_write;
  logic req_use_wb;
  logic req_room;
  logic req_go;
  flight_t req_flight;

  // Delay line and merge
  logic [ReadLatency-1:0] pipe_valid_q;
  flight_t pipe_q[ReadLatency];
  flight_t merge_in;
  logic merge_valid;
  logic [FlightW-1:0] in_flight;
  hf_wbk_t merged;

  // Output queue
  logic out_full;
  logic out_empty;
  logic [OutCountW-1:0] out_count;

  // Only merge reads carry a write buffer entry, scrub and sparing keep the line
  assign req_use_wb = req_item_q.meta.kind == HF_KIND_RMW;

  // Decide the write-back of a background line
  // A scrub rewrites a line it corrected, unless every correction lay on the
  // failed device's group, and rewrites an unreadable line with the poison
  // marking. Sparing rewrites every line in the new layout.
  assign req_bg = req_item_q.meta.kind inside {HF_KIND_SCRUB, HF_KIND_SPARE};

  always_comb begin
    req_write = 1'b1;
    if (req_item_q.meta.kind == HF_KIND_SCRUB) begin
      unique case (req_item_q.state)
        HF_LINE_CORRECTED: req_write = !req_failed_only_q;
        HF_LINE_UNCORR:    req_write = 1'b1;
        default:           req_write = 1'b0;
      endcase
    end
  end

  // Start an item when the output queue can take everything in flight
  always_comb begin
    in_flight = '0;
    for (int unsigned i = 0; i < ReadLatency; i++) in_flight += FlightW'(pipe_valid_q[i]);
  end

  assign req_room = (OutCountW + 1)'(out_count) + (OutCountW + 1)'(in_flight) <
                    (OutCountW + 1)'(OutDepth);
  assign wb_rd_req_o = req_valid_q && req_use_wb && req_room;
  assign wb_rd_entry_o = req_item_q.meta.entry;
  assign req_go = req_valid_q && req_write && req_room && (!req_use_wb || wb_rd_gnt_i);
  assign in_ready_o = !req_valid_q || req_go || (skip_valid_o && skip_ready_i);

  // Hand a line with no write-back to the return buffer, which frees its context
  assign skip_valid_o = req_valid_q && !req_write;
  assign skip_o.kind = req_item_q.meta.kind;
  assign skip_o.line = req_item_q.meta.line;
  assign skip_o.wctx = req_item_q.meta.wctx;
  assign skip_o.written = 1'b0;
  assign skip_o.err = 1'b0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) req_valid_q <= 1'b0;
    else if (in_ready_o) req_valid_q <= in_valid_i;
  end

  always_ff @(posedge clk_i) begin
    if (in_ready_o && in_valid_i) begin
      req_item_q        <= in_i;
      req_failed_only_q <= in_failed_only_i;
    end
  end

  // Poison the result of a poisoned or uncorrectable old line
  assign req_flight.use_wb = req_use_wb;
  assign req_flight.wctx = req_item_q.meta.wctx;
  assign req_flight.poison = req_item_q.meta.poison ||
                             req_item_q.state inside {HF_LINE_POISON, HF_LINE_UNCORR};
  assign req_flight.data = req_item_q.data;

  // Wait for the write buffer data
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) pipe_valid_q <= '0;
    else pipe_valid_q <= {pipe_valid_q[ReadLatency-2:0], req_go};
  end

  always_ff @(posedge clk_i) begin
    pipe_q[0] <= req_flight;
    for (int unsigned i = 1; i < ReadLatency; i++) pipe_q[i] <= pipe_q[i-1];
  end

  assign merge_valid = pipe_valid_q[ReadLatency-1];
  assign merge_in = pipe_q[ReadLatency-1];

  // Merge bytewise under the entry mask
  always_comb begin
    merged.wctx   = merge_in.wctx;
    merged.poison = merge_in.poison;
    merged.key_id = '0;
    merged.data   = merge_in.data;
    if (merge_in.use_wb) begin
      for (int unsigned i = 0; i < HF_MASK_W; i++) begin
        if (wb_rd_mask_i[i]) merged.data[8*i+:8] = wb_rd_data_i[8*i+:8];
      end
    end
  end

  hf_fifo #(
      .T    (hf_wbk_t),
      .Depth(OutDepth)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .push_i     (merge_valid),
      .push_data_i(merged),
      .full_o     (out_full),
      .pop_i      (wbk_valid_o && wbk_ready_i),
      .pop_data_o (wbk_o),
      .empty_o    (out_empty),
      .count_o    (out_count)
  );

  assign wbk_valid_o = !out_empty;

`ifndef SYNTHESIS
  initial begin
    assert (ReadLatency >= 2)
    else $fatal(1, "hf_rmw delay line needs two stages");
  end

  a_ctrl_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {in_valid_i, wb_rd_gnt_i, wb_rd_valid_i, wbk_ready_i, skip_ready_i}
  ));

  // Only a scrub may skip its write-back, and a host merge always writes
  a_skip_scrub :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   skip_valid_o |-> req_item_q.meta.kind == HF_KIND_SCRUB);
  a_skip_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   skip_valid_o && !skip_ready_i |=> skip_valid_o && $stable(
      skip_o
  ));
  a_bg_no_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid_q && req_bg |-> !wb_rd_req_o);

  // Write buffer data matches the items that asked for it
  a_wb_data_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wb_rd_valid_i == (merge_valid && merge_in.use_wb));
  a_gnt_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wb_rd_gnt_i |-> wb_rd_req_o);

  // Handshakes hold their payload
  a_in_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   in_valid_i && !in_ready_o |=> in_valid_i && $stable(
      in_i
  ));
  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wb_rd_req_o && !wb_rd_gnt_i |=> wb_rd_req_o && $stable(
      wb_rd_entry_o
  ));
  a_wbk_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wbk_valid_o && !wbk_ready_i |=> wbk_valid_o && $stable(
      wbk_o
  ));

  // The output queue always has room for a merged line
  a_out_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) merge_valid |-> !out_full);
`endif

endmodule
