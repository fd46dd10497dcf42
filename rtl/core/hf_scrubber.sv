// Patrol and demand scrubber

module hf_scrubber
  import hf_pkg::*;
#(
    parameter hf_cfg_t Cfg = HF_CFG_DEFAULT,
    parameter int unsigned DemandDepth = 8,
    localparam int unsigned CountW = 32
) (
    input logic clk_i,
    // Reset is both the flop reset and the assertion disable
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Only scrub_en and scrub_interval are used
    /* verilator lint_off UNUSEDSIGNAL */
    input hf_rt_cfg_t rt_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Correction records of the subchannels; host, device counts and RMW records are not used
    /* verilator lint_off UNUSEDSIGNAL */
    input logic         [Cfg.NumSubch-1:0] rec_valid_i,
    input hf_corr_rec_t [Cfg.NumSubch-1:0] rec_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Background ports of the subchannels
    output logic        [Cfg.NumSubch-1:0] bg_valid_o,
    output hf_bg_req_t  [Cfg.NumSubch-1:0] bg_o,
    input  logic        [Cfg.NumSubch-1:0] bg_ready_i,
    input  logic        [Cfg.NumSubch-1:0] done_valid_i,
    input  hf_bg_done_t [Cfg.NumSubch-1:0] done_i,

    // Status per subchannel
    output logic [Cfg.NumSubch-1:0][HF_SUB_LINE_W-1:0] patrol_o,
    output logic [Cfg.NumSubch-1:0][       CountW-1:0] done_count_o,
    output logic [Cfg.NumSubch-1:0][       CountW-1:0] written_count_o,
    output logic [Cfg.NumSubch-1:0][       CountW-1:0] err_count_o,
    output logic [Cfg.NumSubch-1:0][       CountW-1:0] drop_count_o
);

  localparam int unsigned NumSubch = Cfg.NumSubch;
  localparam int unsigned OutW = 8;

  function automatic logic [CountW-1:0] saturating_add(logic [CountW-1:0] count, logic step);
    return (step && !(&count)) ? count + CountW'(1) : count;
  endfunction

  // Cycles from one patrol read to the next, an interval of 0 behaves as 1
  logic [HF_PERIOD_W-1:0] reload;
  assign reload = (rt_cfg_i.scrub_interval == '0) ? '0 : rt_cfg_i.scrub_interval - HF_PERIOD_W'(1);

  for (genvar s = 0; s < NumSubch; s++) begin : g_subch
    // Patrol timer and pointer
    logic [HF_PERIOD_W-1:0] timer_q;
    logic due_q;
    logic fire;
    logic [HF_SUB_LINE_W-1:0] patrol_q;

    // Demand queue
    logic demand_want;
    logic demand_repeat;
    logic demand_push;
    logic demand_drop;
    logic demand_full;
    logic demand_empty;
    logic demand_pop;
    logic [HF_SUB_LINE_W-1:0] demand_head;
    logic [HF_SUB_LINE_W-1:0] last_push_q;

    // Request register
    logic req_valid_q;
    logic req_demand_q;
    logic [HF_SUB_LINE_W-1:0] req_line_q;
    logic req_take;
    logic req_free;
    logic load_patrol;

    // Sequences at the subchannel
    logic [OutW-1:0] out_q;

    // Count a patrol read due every interval while enabled
    // The timer counts up, so that a shorter interval takes effect at once.
    assign fire = rt_cfg_i.scrub_en && timer_q >= reload;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        timer_q <= '0;
        due_q   <= 1'b0;
      end else if (!rt_cfg_i.scrub_en) begin
        timer_q <= '0;
        due_q   <= 1'b0;
      end else begin
        timer_q <= fire ? '0 : timer_q + HF_PERIOD_W'(1);
        due_q   <= fire || (due_q && !load_patrol);
      end
    end

    // Queue host lines that were corrected, uncorrectable or read with an error
    assign demand_want   = rec_valid_i[s] && rec_i[s].kind == HF_KIND_HOST && !rec_i[s].failed_only;
    assign demand_repeat = !demand_empty && last_push_q == rec_i[s].line;
    assign demand_push   = demand_want && !demand_repeat && !demand_full;
    assign demand_drop   = demand_want && !demand_repeat && demand_full;

    /* verilator lint_off PINCONNECTEMPTY */
    hf_fifo #(
        .T    (logic [HF_SUB_LINE_W-1:0]),
        .Depth(DemandDepth)
    ) u_demand (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .push_i     (demand_push),
        .push_data_i(rec_i[s].line),
        .full_o     (demand_full),
        .pop_i      (demand_pop),
        .pop_data_o (demand_head),
        .empty_o    (demand_empty),
        .count_o    ()
    );
    /* verilator lint_on PINCONNECTEMPTY */

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) last_push_q <= '0;
      else if (demand_push) last_push_q <= rec_i[s].line;
    end

    // Load demand lines before patrol lines
    assign req_take = req_valid_q && bg_ready_i[s];
    assign req_free = !req_valid_q || req_take;
    assign demand_pop = req_free && !demand_empty;
    assign load_patrol = req_free && demand_empty && due_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        req_valid_q  <= 1'b0;
        req_demand_q <= 1'b0;
        req_line_q   <= '0;
        patrol_q     <= '0;
      end else begin
        if (req_free) req_valid_q <= demand_pop || load_patrol;
        if (req_free) req_demand_q <= demand_pop;
        if (demand_pop) req_line_q <= demand_head;
        else if (load_patrol) req_line_q <= patrol_q;
        if (load_patrol) patrol_q <= patrol_q + HF_SUB_LINE_W'(1);
      end
    end

    assign bg_valid_o[s]  = req_valid_q;
    assign bg_o[s].kind   = HF_KIND_SCRUB;
    assign bg_o[s].demand = req_demand_q;
    assign bg_o[s].line   = req_line_q;

    // Count sequences and their outcomes
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        out_q              <= '0;
        done_count_o[s]    <= '0;
        written_count_o[s] <= '0;
        err_count_o[s]     <= '0;
        drop_count_o[s]    <= '0;
      end else begin
        out_q <= out_q + OutW'(req_take) - OutW'(done_valid_i[s]);
        done_count_o[s] <= saturating_add(done_count_o[s], done_valid_i[s]);
        written_count_o[s] <= saturating_add(
            written_count_o[s], done_valid_i[s] && done_i[s].written
        );
        err_count_o[s] <= saturating_add(err_count_o[s], done_valid_i[s] && done_i[s].err);
        drop_count_o[s] <= saturating_add(drop_count_o[s], demand_drop);
      end
    end

    assign patrol_o[s] = patrol_q;

`ifndef SYNTHESIS
    a_bg_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        bg_valid_o[s] && !bg_ready_i[s] |=> bg_valid_o[s] && $stable(
        bg_o[s]
    ));
    a_done_outstanding :
    assert property (@(posedge clk_i) disable iff (!rst_ni) done_valid_i[s] |-> out_q != '0);
    a_out_no_wrap :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(req_take && &out_q));
    a_done_kind :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        done_valid_i[s] |-> done_i[s].kind == HF_KIND_SCRUB && (done_i[s].written || !done_i[s].err));
    a_no_push_full :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(demand_push && demand_full));
    a_demand_first :
    assert property (@(posedge clk_i) disable iff (!rst_ni) load_patrol |-> demand_empty);
    a_patrol_enabled :
    assert property (@(posedge clk_i) disable iff (!rst_ni) load_patrol |-> $past(
        rt_cfg_i.scrub_en
    ));
`endif
  end

endmodule
