// Host port cover points

module hf_cover_host_port (
    input logic clk_i,
    input logic rst_ni,
    input logic ingress_full_i,
    input logic rsp_credit_none_i,
    input logic rsp_waiting_i,
    input logic timeout_i,
    input logic req_seen_i,
    input logic req_no_credit_i,
    input logic req_bad_opcode_i,
    input logic req_bad_mask_i,
    input logic req_tag_busy_i,
    input logic rsp_credit_overflow_i
);

  // Limits
  req_credits_exhausted :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ingress_full_i);
  rsp_credits_exhausted :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rsp_credit_none_i && rsp_waiting_i);
  timeout_fired :
  cover property (@(posedge clk_i) disable iff (!rst_ni) timeout_i);

  // Protocol errors
  proto_no_credit :
  cover property (@(posedge clk_i) disable iff (!rst_ni) req_seen_i && req_no_credit_i);
  proto_bad_opcode :
  cover property (@(posedge clk_i) disable iff (!rst_ni) req_seen_i && req_bad_opcode_i);
  proto_bad_mask :
  cover property (@(posedge clk_i) disable iff (!rst_ni) req_seen_i && req_bad_mask_i);
  proto_tag_busy :
  cover property (@(posedge clk_i) disable iff (!rst_ni) req_seen_i && req_tag_busy_i);
  proto_rsp_credit :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rsp_credit_overflow_i);

endmodule
