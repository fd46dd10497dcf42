// Host port tag table

module hf_host_tags
  import hf_pkg::*;
(
    input logic clk_i,
    // Reset is both the flop reset and the assertion disable
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Port reset
    input logic clear_i,

    // Request lookup and acceptance
    input  logic       [HF_TAG_W-1:0] req_tag_i,
    input  hf_opcode_e                req_opcode_i,
    output logic                      req_busy_o,
    output logic       [HF_GEN_W-1:0] req_gen_o,
    input  logic                      accept_i,

    // Tag lookup for the stale check
    input  logic [HF_TAG_W-1:0] chk_tag_i,
    output logic [HF_GEN_W-1:0] chk_gen_o,
    output logic                chk_busy_o,

    // Entry bound at allocation
    input  logic                  bind_valid_i,
    input  logic [  HF_TAG_W-1:0] bind_tag_i,
    input  logic [  HF_GEN_W-1:0] bind_gen_i,
    input  logic [HF_ENTRY_W-1:0] bind_entry_i,
    output logic                  bind_ok_o,

    // Error responses from the allocation stage
    input  logic [HF_TAG_W-1:0] err_tag_i,
    input  logic [HF_GEN_W-1:0] err_gen_i,
    output logic                err_ok_o,
    output logic                err_write_o,
    input  logic                err_push_i,

    // Switch responses
    input  logic [  HF_TAG_W-1:0] sw_tag_i,
    input  logic [  HF_GEN_W-1:0] sw_gen_i,
    input  logic [HF_ENTRY_W-1:0] sw_entry_i,
    output logic                  sw_ok_o,
    input  logic                  sw_deliver_i,

    // Timeout sweep
    input  logic [HF_TAG_W-1:0] sweep_tag_i,
    output logic                sweep_busy_o,
    input  logic                timeout_push_i,

    // Timed-out tags waiting for their response
    output logic                timeout_pick_valid_o,
    output logic [HF_TAG_W-1:0] timeout_pick_tag_o,
    input  logic                timeout_load_i,

    // Local responses sent or dropped
    input  logic                local_pop_i,
    input  logic [HF_TAG_W-1:0] local_tag_i,
    input  logic                timeout_pop_i,
    input  logic [HF_TAG_W-1:0] timeout_tag_i,
    output logic                timeout_write_o
);

  // Tag table
  logic [HF_TAGS-1:0]                 tag_busy_q;
  logic [HF_TAGS-1:0]                 tag_pend_q;
  logic [HF_TAGS-1:0]                 tag_bound_q;
  logic [HF_TAGS-1:0]                 tag_write_q;
  logic [HF_TAGS-1:0][  HF_GEN_W-1:0] tag_gen_q;
  logic [HF_TAGS-1:0][HF_ENTRY_W-1:0] tag_entry_q;

  // Timed-out tags
  logic [HF_TAGS-1:0]                 timeout_wait_q;
  logic [HF_TAGS-1:0]                 timeout_pick_onehot;

  // Lookups and updates
  logic                               bind_ok;
  logic [HF_TAGS-1:0]                 accept_hit;
  logic [HF_TAGS-1:0]                 bind_hit;
  logic [HF_TAGS-1:0]                 deliver_hit;
  logic [HF_TAGS-1:0]                 err_hit;
  logic [HF_TAGS-1:0]                 timeout_hit;
  logic [HF_TAGS-1:0]                 send_hit;

  // Look up the request's tag
  assign req_busy_o = tag_busy_q[req_tag_i];
  assign req_gen_o = tag_gen_q[req_tag_i];

  // Look up tags for the firewall, binds and errors
  assign chk_busy_o = tag_busy_q[chk_tag_i] && !tag_pend_q[chk_tag_i];
  assign chk_gen_o = tag_gen_q[chk_tag_i];

  assign bind_ok = bind_valid_i && tag_busy_q[bind_tag_i] && !tag_pend_q[bind_tag_i] &&
                   tag_gen_q[bind_tag_i] == bind_gen_i;
  assign bind_ok_o = bind_ok;

  assign err_ok_o = tag_busy_q[err_tag_i] && !tag_pend_q[err_tag_i] && !tag_bound_q[err_tag_i] &&
                    tag_gen_q[err_tag_i] == err_gen_i;
  assign err_write_o = tag_write_q[err_tag_i];

  // Match a switch response against its tag
  assign sw_ok_o = tag_busy_q[sw_tag_i] && !tag_pend_q[sw_tag_i] && tag_bound_q[sw_tag_i] &&
                   tag_gen_q[sw_tag_i] == sw_gen_i && tag_entry_q[sw_tag_i] == sw_entry_i;

  // Look up the swept tag
  assign sweep_busy_o = tag_busy_q[sweep_tag_i] && !tag_pend_q[sweep_tag_i];

  // Pick the lowest waiting timed-out tag
  hf_ffs #(
      .W(HF_TAGS)
  ) u_timeout_pick (
      .in_i    (timeout_wait_q),
      .valid_o (timeout_pick_valid_o),
      .idx_o   (timeout_pick_tag_o),
      .onehot_o(timeout_pick_onehot)
  );

  // Opcode class of the staged timed-out tag, read from the staged tag's
  // register rather than from the pick, which keeps the 256-way pick off the
  // path. The class is written only at acceptance, and the tag stays busy
  // until its timeout response is sent or dropped, so it holds meanwhile.
  assign timeout_write_o = tag_write_q[timeout_tag_i];

  // Decode the tag of each update
  always_comb begin
    for (int unsigned t = 0; t < HF_TAGS; t++) begin
      accept_hit[t] = accept_i && req_tag_i == HF_TAG_W'(t);
      bind_hit[t] = bind_ok && bind_tag_i == HF_TAG_W'(t);
      deliver_hit[t] = sw_deliver_i && sw_tag_i == HF_TAG_W'(t);
      err_hit[t] = err_push_i && err_tag_i == HF_TAG_W'(t);
      timeout_hit[t] = timeout_push_i && sweep_tag_i == HF_TAG_W'(t);
      send_hit[t] = (local_pop_i && local_tag_i == HF_TAG_W'(t)) ||
                    (timeout_pop_i && timeout_tag_i == HF_TAG_W'(t));
    end
  end

  // Update the tag table. The loops are procedural, because the flow's
  // front end gives a black-boxed module's generate variable to its instance
  // as a parameter, which the macro's Liberty view does not have.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_busy_q     <= '0;
      tag_pend_q     <= '0;
      tag_bound_q    <= '0;
      tag_gen_q      <= '0;
      timeout_wait_q <= '0;
    end else begin
      for (int unsigned t = 0; t < HF_TAGS; t++) begin
        if (accept_hit[t]) begin
          tag_busy_q[t]  <= 1'b1;
          tag_bound_q[t] <= 1'b0;
        end
        if (bind_hit[t]) begin
          tag_bound_q[t] <= 1'b1;
        end
        if (deliver_hit[t]) begin
          tag_busy_q[t]  <= 1'b0;
          tag_bound_q[t] <= 1'b0;
        end
        if (err_hit[t]) begin
          tag_pend_q[t] <= 1'b1;
        end
        if (timeout_hit[t]) begin
          tag_pend_q[t] <= 1'b1;
          tag_bound_q[t] <= 1'b0;
          tag_gen_q[t] <= tag_gen_q[t] + 1'b1;
          timeout_wait_q[t] <= 1'b1;
        end
        if (timeout_load_i && timeout_pick_onehot[t]) begin
          timeout_wait_q[t] <= 1'b0;
        end
        if (send_hit[t]) begin
          tag_busy_q[t] <= 1'b0;
          tag_pend_q[t] <= 1'b0;
        end
        if (clear_i) begin
          tag_busy_q[t] <= 1'b0;
          tag_pend_q[t] <= 1'b0;
          tag_bound_q[t] <= 1'b0;
          tag_gen_q[t] <= tag_gen_q[t] + 1'b1;
          timeout_wait_q[t] <= 1'b0;
        end
      end
    end
  end

  // Entry and opcode class are only read while the tag is busy
  always_ff @(posedge clk_i) begin
    for (int unsigned t = 0; t < HF_TAGS; t++) begin
      if (accept_hit[t]) begin
        tag_write_q[t] <= req_opcode_i != HF_OP_RD;
      end
      if (bind_hit[t]) begin
        tag_entry_q[t] <= bind_entry_i;
      end
    end
  end

`ifndef SYNTHESIS
  // Table invariants
  a_pend_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (tag_pend_q & ~tag_busy_q) == '0);
  a_bound_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (tag_bound_q & (~tag_busy_q | tag_pend_q)) == '0);
  a_timeout_wait_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (timeout_wait_q & ~(tag_busy_q & tag_pend_q)) == '0);

  // Local responses are taken only for busy, pending tags
  a_send_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      local_pop_i |-> tag_busy_q[local_tag_i] && tag_pend_q[local_tag_i]);
  a_timeout_send_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      timeout_pop_i |-> tag_busy_q[timeout_tag_i] && tag_pend_q[timeout_tag_i] &&
      !timeout_wait_q[timeout_tag_i]);
  a_deliver_not_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sw_deliver_i |-> !timeout_wait_q[sw_tag_i]);

  // The wait set grows by each timeout and shrinks by each load
  a_timeout_wait_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !clear_i |=> $countones(
      timeout_wait_q
  ) == $past(
      $countones(timeout_wait_q) + 32'(timeout_push_i) - 32'(timeout_load_i)
  ));
  a_timeout_load_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) timeout_load_i |-> timeout_pick_valid_o);

  // A port reset frees every tag and steps every generation
  a_clear_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      clear_i |=> tag_busy_q == '0 && timeout_wait_q == '0);
  for (genvar t = 0; t < HF_TAGS; t++) begin : gen_tag_sva
    a_gen_step :
    assert property (@(posedge clk_i) disable iff (!rst_ni) clear_i |=> tag_gen_q[t] == $past(
        tag_gen_q[t]
    ) + 1'b1);
  end
`endif

endmodule
