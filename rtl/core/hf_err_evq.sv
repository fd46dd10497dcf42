// Event queue, overflow record and MSI

module hf_err_evq
  import hf_pkg::*;
#(
    parameter hf_cfg_t Cfg = HF_CFG_DEFAULT,
    parameter int unsigned NumLoss = 2,
    localparam int unsigned CountW = $clog2(Cfg.EventDepth + 1)
) (
    input logic clk_i,
    // Reset is both the flop reset and the assertion disable
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic                     msi_en_i,
    input logic [HF_MSI_DATA_W-1:0] msi_data_i,

    // One event a cycle, and events lost before the queue
    input logic                    push_i,
    input hf_event_t               push_event_i,
    input logic      [NumLoss-1:0] loss_i,
    input hf_event_e [NumLoss-1:0] loss_kind_i,
    input logic                    idle_i,

    input  logic                   pop_i,
    output logic                   valid_o,
    output hf_event_t              head_o,
    output logic                   overflow_o,
    output logic      [CountW-1:0] count_o,

    output logic                     msi_valid_o,
    output logic [HF_MSI_DATA_W-1:0] msi_data_o,
    input  logic                     msi_ready_i
);

  // The overflow record stays in its own flops behind the stored records
  localparam int unsigned StoreDepth = Cfg.EventDepth - 1;
  localparam int unsigned StoreCountW = $clog2(StoreDepth + 1);
  localparam int unsigned Groups = 8;
  localparam int unsigned GroupW = 4;
  localparam int unsigned TotalW = HF_MAX_HOSTS;
  localparam int unsigned AddW = $clog2(NumLoss + 2);
  localparam int unsigned LeafW = 32;

  logic store_full;
  logic store_empty;
  logic [StoreCountW-1:0] store_count;
  hf_event_t store_head;
  logic store_push;
  logic store_pop;

  logic open_q;
  logic open_eff;
  logic tally_q;
  logic tally_eff;
  logic pop_any;
  logic pop_open;
  logic pop_front;
  logic store_room;
  logic push_lost;
  logic move_front;
  logic front_q;
  logic [Groups-1:0][GroupW-1:0] front_group_q;
  logic [TotalW-1:0] front_total_q;
  logic [Groups-1:0][LeafW-1:0] group_hit;
  logic [Groups-1:0][AddW-1:0] group_add;
  logic [AddW-1:0] total_add;
  logic [Groups-1:0][GroupW-1:0] group_count_q;
  logic [Groups-1:0][GroupW-1:0] group_count_d;
  logic [TotalW-1:0] total_q;
  logic [TotalW-1:0] total_d;

  logic was_empty_q;
  logic popped_q;
  logic msi_request;
  logic msi_pending_q;
  logic msi_issue;

  // Type group of an event in the overflow record
  function automatic logic [2:0] kind_group(hf_event_e kind);
    case (kind)
      HF_EV_CORRECTED: return 3'd0;
      HF_EV_UNCORR: return 3'd1;
      HF_EV_RD_ERR: return 3'd2;
      HF_EV_WR_ERR: return 3'd3;
      HF_EV_FIREWALL: return 3'd4;
      HF_EV_DEV_FAILED, HF_EV_DEV_REFUSED, HF_EV_POISON_FULL: return 3'd5;
      HF_EV_SPARE_DONE, HF_EV_SPARE_ERR, HF_EV_SPARE_STOP: return 3'd6;
      default: return 3'd7;
    endcase
  endfunction

  // Count set bits with an adder tree
  function automatic logic [AddW-1:0] count_ones(logic [LeafW-1:0] bits);
    logic [LeafW-1:0][AddW-1:0] sum;
    for (int unsigned i = 0; i < LeafW; i++) sum[i] = AddW'(bits[i]);
    for (int unsigned span = 1; span < LeafW; span = span * 2) begin
      for (int unsigned i = 0; i + span < LeafW; i = i + 2 * span) sum[i] = sum[i] + sum[i+span];
    end
    return sum[0];
  endfunction

  function automatic logic [GroupW-1:0] sat_group(logic [GroupW-1:0] value, logic [AddW-1:0] inc);
    logic [GroupW+AddW-1:0] sum;
    sum = (GroupW + AddW)'(value) + (GroupW + AddW)'(inc);
    return sum > (GroupW + AddW)'({GroupW{1'b1}}) ? '1 : sum[GroupW-1:0];
  endfunction

  function automatic logic [TotalW-1:0] sat_total(logic [TotalW-1:0] value, logic [AddW-1:0] inc);
    logic [TotalW:0] sum;
    sum = {1'b0, value} + (TotalW + 1)'(inc);
    return sum[TotalW] ? '1 : sum[TotalW-1:0];
  endfunction

  // Stored records
  hf_fifo #(
      .T    (hf_event_t),
      .Depth(StoreDepth)
  ) u_store (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .push_i     (store_push),
      .push_data_i(push_event_i),
      .full_o     (store_full),
      .pop_i      (store_pop),
      .pop_data_o (store_head),
      .empty_o    (store_empty),
      .count_o    (store_count)
  );

  // Pop the head, a frozen overflow record first and an open one last
  assign pop_any = pop_i && valid_o;
  assign pop_front = pop_i && front_q;
  assign store_pop = pop_i && !front_q && !store_empty;
  assign pop_open = pop_i && !front_q && store_empty && open_q;

  // Freeze an open record that reaches the head. Software reads the head and
  // pops it in separate register accesses, so a record that still counted
  // would lose the events counted between the read and the pop.
  assign move_front = open_q && !front_q && store_empty && !pop_open;
  assign open_eff = open_q && !pop_open && !move_front;

  // Store an event only while no overflow record is open. A pop in the same
  // cycle does not make room. Behind a frozen record one slot stays free for
  // the next overflow record, so the queue never holds more than its depth.
  assign store_room = !store_full && !(front_q && store_count == StoreCountW'(StoreDepth - 1));
  assign store_push = push_i && !open_eff && store_room;
  assign push_lost = push_i && !store_push;

  // Count the losses of this cycle by group, the lost push in the last leaf
  always_comb begin
    for (int unsigned g = 0; g < Groups; g++) begin
      group_hit[g] = '0;
      for (int unsigned i = 0; i < NumLoss; i++) begin
        group_hit[g][i] = loss_i[i] && kind_group(loss_kind_i[i]) == 3'(g);
      end
      group_hit[g][LeafW-1] = push_lost && kind_group(push_event_i.kind) == 3'(g);
      group_add[g] = count_ones(group_hit[g]);
    end
    total_add = count_ones({push_lost, (LeafW - 1)'(loss_i)});
  end

  // Losses before the queue are tallied while stored records still come.
  // The tally becomes the overflow record when a push finds no room, or
  // once the unit is idle, so a storm fills the queue before it overflows.
  assign tally_eff = tally_q && !pop_open && !move_front;

  always_comb begin
    for (int unsigned g = 0; g < Groups; g++) begin
      group_count_d[g] = sat_group(tally_eff ? group_count_q[g] : '0, group_add[g]);
    end
    total_d = sat_total(tally_eff ? total_q : '0, total_add);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q        <= 1'b0;
      tally_q       <= 1'b0;
      group_count_q <= '0;
      total_q       <= '0;
    end else begin
      open_q <= open_eff || push_lost || (tally_eff && idle_i);
      if (total_add != '0 || pop_open || move_front) begin
        tally_q       <= tally_eff || total_add != '0;
        group_count_q <= group_count_d;
        total_q       <= total_d;
      end
    end
  end

  // Hold the frozen record until it is popped
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      front_q       <= 1'b0;
      front_group_q <= '0;
      front_total_q <= '0;
    end else if (move_front) begin
      front_q       <= 1'b1;
      front_group_q <= group_count_q;
      front_total_q <= total_q;
    end else if (pop_front) begin
      front_q <= 1'b0;
    end
  end

  // Head and status
  assign count_o    = CountW'(store_count) + CountW'(open_q) + CountW'(front_q);
  assign valid_o    = front_q || !store_empty || open_q;
  assign overflow_o = front_q || (store_empty && open_q);

  always_comb begin
    head_o = store_head;
    if (front_q) begin
      head_o       = '0;
      head_o.kind  = HF_EV_OVERFLOW;
      head_o.hosts = front_total_q;
      head_o.info  = HF_EVENT_INFO_W'(front_group_q);
    end else if (store_empty) begin
      head_o       = '0;
      head_o.kind  = HF_EV_OVERFLOW;
      head_o.hosts = total_q;
      head_o.info  = HF_EVENT_INFO_W'(group_count_q);
    end
  end

  // Ask for a message when the queue turns non-empty, or stays non-empty
  // after a pop
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      was_empty_q <= 1'b1;
      popped_q    <= 1'b0;
    end else begin
      was_empty_q <= !valid_o;
      popped_q    <= pop_any;
    end
  end

  assign msi_request = valid_o && (was_empty_q || popped_q);

  // A request while a message waits for ready is covered by that message
  assign msi_issue   = !msi_valid_o && msi_en_i && valid_o && (msi_pending_q || msi_request);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      msi_valid_o   <= 1'b0;
      msi_data_o    <= '0;
      msi_pending_q <= 1'b0;
    end else begin
      if (msi_issue) begin
        msi_valid_o <= 1'b1;
        msi_data_o  <= msi_data_i;
      end else if (msi_ready_i) begin
        msi_valid_o <= 1'b0;
      end
      msi_pending_q <= !msi_valid_o && !msi_issue && valid_o && (msi_pending_q || msi_request);
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (NumLoss < LeafW)
    else $fatal(1, "hf_err_evq counts at most %0d losses a cycle", LeafW - 1);
  end

  a_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_o <= CountW'(Cfg.EventDepth));
  a_open_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   overflow_o && !front_q |-> count_o == CountW'(1));
  a_no_store_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni) open_eff |-> !store_push);
  a_front_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   front_q |-> store_count < StoreCountW'(StoreDepth));
  a_front_frozen :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   front_q && !pop_front |=> front_q && $stable(
      front_group_q
  ) && $stable(
      front_total_q
  ));
  a_open_on_lost_push :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_lost |=> open_q);
  a_open_tallied :
  assert property (@(posedge clk_i) disable iff (!rst_ni) open_q |-> tally_q);
  a_tally_opens :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tally_eff && idle_i |=> open_q);
  a_msi_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   msi_valid_o && !msi_ready_i |=> msi_valid_o && $stable(
      msi_data_o
  ));
  a_msi_nonempty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) msi_issue |-> valid_o);
`endif

endmodule
