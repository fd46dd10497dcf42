// Scheduler host queues

module hf_sched_queues
  import hf_pkg::*;
#(
    parameter hf_cfg_t Cfg = HF_CFG_DEFAULT
) (
    input logic clk_i,
    // Reset is both the flop reset and the assertion disable
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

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

  // Two front registers let the arbiter see the entry behind the head
  localparam int unsigned FrontDepth = 2;
  localparam int unsigned BackDepth = Cfg.HostQDepth - FrontDepth;
  localparam int unsigned CountW = $clog2(Cfg.HostQDepth + 1);
  localparam int unsigned BackCountW = $clog2(BackDepth + 1);

  logic [Cfg.NumHosts-1:0] drop_req;

  for (genvar host = 0; host < Cfg.NumHosts; host++) begin : gen_host
    logic back_push;
    logic back_pop;
    logic back_full;
    logic back_empty;
    hf_desc_t back_head;
    logic [BackCountW-1:0] back_count;

    logic [FrontDepth-1:0] front_valid_d;
    logic [FrontDepth-1:0] front_valid_q;
    hf_desc_t [FrontDepth-1:0] front_d;
    hf_desc_t [FrontDepth-1:0] front_q;
    logic [FrontDepth-1:0] shifted_valid;
    hf_desc_t [FrontDepth-1:0] shifted;
    logic fill_valid;
    hf_desc_t fill;

    logic [CountW-1:0] total_d;
    logic [CountW-1:0] total_q;
    logic ready_q;
    logic remove;
    logic [FrontDepth-1:0] doomed;

    // Mark heads that a retiring host must not issue. Drain mode still
    // issues writes, partial writes included.
    for (genvar k = 0; k < FrontDepth; k++) begin : gen_doomed
      assign doomed[k] = retire_i[host] && (!drain_i[host] || front_q[k].opcode == HF_OP_RD);
    end

    // Remove a marked head once the check stages are clear of its host
    assign drop_req[host] = front_valid_q[0] && doomed[0] && !hold_i[host] && disc_ready_i[host];
    assign remove = pop_i[host] || drop_o[host];

    hf_fifo #(
        .T    (hf_desc_t),
        .Depth(BackDepth)
    ) u_back (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .push_i     (back_push),
        .push_data_i(desc_i[host]),
        .full_o     (back_full),
        .pop_i      (back_pop),
        .pop_data_o (back_head),
        .empty_o    (back_empty),
        .count_o    (back_count)
    );

    // Shift out the popped head
    always_comb begin
      shifted_valid = front_valid_q;
      shifted       = front_q;
      if (remove) begin
        shifted_valid = {1'b0, front_valid_q[1]};
        shifted[0]    = front_q[1];
      end
    end

    // Refill one front slot, from the back queue first so order holds
    assign fill_valid = !back_empty || push_i[host];
    assign fill       = back_empty ? desc_i[host] : back_head;

    always_comb begin
      front_valid_d = shifted_valid;
      front_d       = shifted;
      back_pop      = 1'b0;
      back_push     = push_i[host];
      if (fill_valid && !shifted_valid[1]) begin
        if (shifted_valid[0]) begin
          front_valid_d[1] = 1'b1;
          front_d[1]       = fill;
        end else begin
          front_valid_d[0] = 1'b1;
          front_d[0]       = fill;
        end
        back_pop  = !back_empty;
        back_push = push_i[host] && !back_empty;
      end
    end

    // Count the whole queue for the registered ready
    always_comb begin
      total_d = total_q;
      if (push_i[host] && !remove) total_d = total_q + CountW'(1);
      else if (!push_i[host] && remove) total_d = total_q - CountW'(1);
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        front_valid_q <= '0;
        total_q       <= '0;
        ready_q       <= 1'b0;
      end else begin
        front_valid_q <= front_valid_d;
        total_q       <= total_d;
        ready_q       <= total_d < CountW'(Cfg.HostQDepth);
      end
    end

    always_ff @(posedge clk_i) begin
      front_q <= front_d;
    end

    assign ready_o[host]       = ready_q;
    assign front_valid_o[host] = front_valid_q & ~doomed;
    assign front_o[host]       = front_q;

`ifndef SYNTHESIS
    a_push_ready :
    assert property (@(posedge clk_i) disable iff (!rst_ni) push_i[host] |-> ready_q);
    a_pop_valid :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i[host] |-> front_valid_q[0]);
    a_front_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni) front_valid_q[1] |-> front_valid_q[0]);
    a_back_behind_front :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !back_empty |-> front_valid_q == '1);
    a_total :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        total_q == CountW'(back_count) + CountW'(front_valid_q[0]) + CountW'(front_valid_q[1]));
    a_back_no_overflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni) back_push |-> !back_full);
    a_drop_not_pop :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(drop_o[host] && pop_i[host]));
    a_no_doomed_issue :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        drop_o[host] |-> front_valid_q[0] && doomed[0] && !hold_i[host]);
`endif
  end

  // Hand one removed head per cycle to the return path, lowest host first
  always_comb begin
    drop_o = '0;
    disc_o = '0;
    for (int unsigned host = 0; host < Cfg.NumHosts; host++) begin
      if (drop_req[host] && drop_o == '0) begin
        drop_o[host] = 1'b1;
        disc_o       = front_o[host][0];
      end
    end
  end

  assign disc_valid_o = drop_o != '0;

`ifndef SYNTHESIS
  a_drop_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(drop_o));
  a_disc_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (drop_o & ~disc_ready_i) == '0);

  initial begin
    assert (Cfg.HostQDepth > FrontDepth)
    else $fatal(1, "hf_sched_queues needs HostQDepth above %0d", FrontDepth);
  end
`endif

endmodule
