// Firewall and allocation stage

module hf_firewall
  import hf_pkg::*;
#(
    parameter hf_cfg_t Cfg = HF_CFG_DEFAULT
) (
    input logic clk_i,
    // Reset is both the flop reset and the assertion disable
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Host number written into every descriptor
    input logic [HF_HOST_W-1:0] host_id_i,

    // Decoded requests
    input  logic     in_valid_i,
    input  hf_pipe_t in_i,
    output logic     in_ready_o,

    // Port retiring its work, and requests held here
    input  logic flush_i,
    output logic busy_o,

    // Permission copy updates from the pool map
    input logic                      perm_wr_valid_i,
    input logic [HF_PERM_ADDR_W-1:0] perm_wr_addr_i,
    input logic [HF_PERM_WORD_W-1:0] perm_wr_data_i,
    input logic [HF_PERM_WORD_W-1:0] perm_wr_mask_i,
    input logic                      revoke_valid_i,
    input logic [      HF_EXT_W-1:0] revoke_ext_i,

    // Tag lookup for the stale check
    output logic [HF_TAG_W-1:0] chk_tag_o,
    input  logic [HF_GEN_W-1:0] chk_gen_i,
    input  logic                chk_busy_i,

    // Tracker allocation, responses back at the port and the port's open
    // flag, which lets the host take entries beyond its reserved ones
    input  logic                  rsp_back_i,
    input  logic                  rsp_open_i,
    input  logic                  trk_offer_valid_i,
    input  logic [HF_ENTRY_W-1:0] trk_offer_entry_i,
    output logic                  trk_take_o,
    output logic [ HF_DATA_W-1:0] trk_take_data_o,
    output logic [ HF_MASK_W-1:0] trk_take_mask_o,

    // Entry bound to the tag
    output logic                  bind_valid_o,
    output logic [  HF_TAG_W-1:0] bind_tag_o,
    output logic [  HF_GEN_W-1:0] bind_gen_o,
    output logic [HF_ENTRY_W-1:0] bind_entry_o,

    // Subchannel queue push
    input  logic     [Cfg.NumSubch-1:0] q_ready_i,
    output logic                        q_push_o,
    output logic     [  HF_SUBCH_W-1:0] q_subch_o,
    output hf_desc_t                    q_desc_o,

    // Error response
    output logic        err_valid_o,
    output hf_err_rsp_t err_o,
    input  logic        err_ready_i,

    // Violation record
    output logic     viol_valid_o,
    output hf_viol_t viol_o
);

  localparam int unsigned SlotW = $clog2(HF_PERM_PER_WORD);
  localparam int unsigned WaitCntW = $clog2(Cfg.TrkHostMax + 1);

  // Read, write and revoke decode
  logic [HF_EXT_W-1:0] in_ext;
  logic [HF_PERM_ADDR_W-1:0] in_word;
  logic [SlotW-1:0] in_slot;
  logic read_fire;
  logic in_wr_hit;
  logic in_revoke_hit;
  logic [1:0] in_fwd_mask;
  logic [1:0] in_fwd_data;
  logic [HF_PERM_WORD_W-1:0] perm_word;

  // Stage 1, permission read in flight or held
  logic s1_valid_q;
  hf_pipe_t s1_q;
  logic s1_stale_q;
  logic s1_fresh_q;
  logic [1:0] s1_fwd_mask_q;
  logic [1:0] s1_fwd_data_q;
  logic [1:0] s1_perm_q;
  logic [1:0] s1_perm;
  logic [HF_EXT_W-1:0] s1_ext;
  logic [SlotW-1:0] s1_slot;
  logic s1_revoke_hit;
  logic s1_move;

  // Stage 2, check and allocation
  logic s2_valid_q;
  // The host address is not needed past the decoder
  /* verilator lint_off UNUSEDSIGNAL */
  hf_pipe_t s2_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic s2_stale_q;
  logic s2_stale;
  logic [HF_EXT_W-1:0] s2_ext;
  logic s2_revoke_hit;
  logic [1:0] s2_perm;
  logic s2_is_write;
  logic s2_allowed;
  logic s2_error;
  hf_status_e s2_status;
  logic [HF_MAX_SUBCH-1:0] q_ready_all;
  logic s2_q_ready;
  logic s2_alloc;
  logic s2_done;

  // Requests of the host whose response has not come back, and whether it
  // may take one more entry
  logic [WaitCntW-1:0] waiting_d;
  logic [WaitCntW-1:0] waiting_q;
  logic take_ok_q;

  // Issue the permission read as the request enters stage 1
  assign in_ext = {in_i.subch, in_i.line[HF_SUB_LINE_W-1:HF_EXT_LINE_W]};
  assign in_word = in_ext[HF_EXT_W-1:SlotW];
  assign in_slot = in_ext[SlotW-1:0];
  assign in_ready_o = !s1_valid_q || s1_move;
  assign read_fire = in_valid_i && in_ready_o;

  hf_ram_1r1w #(
      .Depth(1 << HF_PERM_ADDR_W),
      .Width(HF_PERM_WORD_W)
  ) u_perm (
      .clk_i  (clk_i),
      .we_i   (perm_wr_valid_i),
      .waddr_i(perm_wr_addr_i),
      .wdata_i(perm_wr_data_i),
      .wmask_i(perm_wr_mask_i),
      .re_i   (read_fire),
      .raddr_i(in_word),
      .rdata_o(perm_word)
  );

  // The RAM returns old bits for a word written in the read cycle, so the
  // written bits are kept beside the read. A revoke in that cycle forces
  // the permission to none.
  assign in_wr_hit = perm_wr_valid_i && perm_wr_addr_i == in_word;
  assign in_revoke_hit = revoke_valid_i && revoke_ext_i == in_ext;

  always_comb begin
    in_fwd_mask = in_wr_hit ? perm_wr_mask_i[2*in_slot+:2] : 2'b00;
    in_fwd_data = perm_wr_data_i[2*in_slot+:2];
    if (in_revoke_hit) begin
      in_fwd_mask = 2'b11;
      in_fwd_data = HF_PERM_NONE;
    end
  end

  // Look up the tag generation for the stale check
  assign chk_tag_o = in_i.tag;

  // Stage 1 register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_fresh_q <= 1'b0;
    end else begin
      if (in_ready_o) begin
        s1_valid_q <= in_valid_i;
      end
      s1_fresh_q <= read_fire;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_fire) begin
      s1_q          <= in_i;
      s1_stale_q    <= !chk_busy_i || chk_gen_i != in_i.gen;
      s1_fwd_mask_q <= in_fwd_mask;
      s1_fwd_data_q <= in_fwd_data;
    end else if (s1_valid_q) begin
      s1_perm_q <= s1_perm;
    end
  end

  // Take the permission from the RAM in the first cycle, then from the
  // held copy, and clear it on a revoke of its extent
  assign s1_slot = s1_ext[SlotW-1:0];
  assign s1_ext = {s1_q.subch, s1_q.line[HF_SUB_LINE_W-1:HF_EXT_LINE_W]};
  assign s1_revoke_hit = revoke_valid_i && revoke_ext_i == s1_ext;

  always_comb begin
    if (s1_fresh_q) begin
      s1_perm = (perm_word[2*s1_slot+:2] & ~s1_fwd_mask_q) | (s1_fwd_data_q & s1_fwd_mask_q);
    end else begin
      s1_perm = s1_perm_q;
    end
    if (s1_revoke_hit) begin
      s1_perm = HF_PERM_NONE;
    end
  end

  assign s1_move = s1_valid_q && (!s2_valid_q || s2_done);

  // Stage 2 register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else if (!s2_valid_q || s2_done) begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_move) begin
      s2_q       <= s1_q;
      s2_q.perm  <= s1_perm;
      s2_stale_q <= s1_stale_q;
    end else if (s2_revoke_hit) begin
      s2_q.perm <= HF_PERM_NONE;
    end
  end

  // Check the permission, a revoke in this cycle already counts
  assign s2_ext = {s2_q.subch, s2_q.line[HF_SUB_LINE_W-1:HF_EXT_LINE_W]};
  assign s2_revoke_hit = s2_valid_q && revoke_valid_i && revoke_ext_i == s2_ext;
  assign s2_perm = s2_revoke_hit ? HF_PERM_NONE : s2_q.perm;
  assign s2_is_write = s2_q.opcode == HF_OP_WR || s2_q.opcode == HF_OP_WR_PTL;
  assign s2_allowed = s2_is_write ? s2_perm == HF_PERM_RW :
                                    (s2_perm == HF_PERM_RO || s2_perm == HF_PERM_RW);
  assign s2_stale = s2_stale_q || flush_i;
  assign s2_error = s2_valid_q && !s2_stale && (s2_q.dec_err || !s2_allowed);
  assign s2_status = s2_q.dec_err ? HF_ST_DECODE_ERR : HF_ST_PERM_ERR;

  // Count the host's requests that wait for their response. Below
  // TrkReserved of them a host may always take an entry. Beyond that it takes
  // one only while its port is open to the response switch, so a host that
  // gives no response credits has at most TrkReserved requests waiting for
  // them. Entries are freed before their responses come back, so the count is
  // held to TrkHostMax here as well.
  assign waiting_d = waiting_q + WaitCntW'(s2_alloc) - WaitCntW'(rsp_back_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= '0;
      take_ok_q <= 1'b0;
    end else begin
      waiting_q <= waiting_d;
      take_ok_q <= (32'(waiting_d) < Cfg.TrkReserved || rsp_open_i) &&
                   32'(waiting_d) < Cfg.TrkHostMax;
    end
  end

  // Allocate only when the entry and the queue slot are both there
  assign q_ready_all = HF_MAX_SUBCH'(q_ready_i);
  assign s2_q_ready = q_ready_all[s2_q.subch];
  assign s2_alloc = s2_valid_q && !s2_stale && !s2_q.dec_err && s2_allowed &&
                    trk_offer_valid_i && take_ok_q && s2_q_ready;
  assign s2_done = s2_valid_q && (s2_stale || (s2_error && err_ready_i) || s2_alloc);

  assign busy_o = s1_valid_q || s2_valid_q;

  assign trk_take_o = s2_alloc;
  assign trk_take_data_o = s2_q.data;
  assign trk_take_mask_o = s2_q.mask;

  assign bind_valid_o = s2_alloc;
  assign bind_tag_o = s2_q.tag;
  assign bind_gen_o = s2_q.gen;
  assign bind_entry_o = trk_offer_entry_i;

  assign q_push_o = s2_alloc;
  assign q_subch_o = s2_q.subch;

  always_comb begin
    q_desc_o        = '0;
    q_desc_o.opcode = s2_q.opcode;
    q_desc_o.host   = host_id_i;
    q_desc_o.tag    = s2_q.tag;
    q_desc_o.gen    = s2_q.gen;
    q_desc_o.entry  = trk_offer_entry_i;
    q_desc_o.line   = s2_q.line;
    q_desc_o.poison = s2_q.poison;
  end

  // Answer a miss or a violation with no data
  assign err_valid_o = s2_error;

  always_comb begin
    err_o        = '0;
    err_o.tag    = s2_q.tag;
    err_o.gen    = s2_q.gen;
    err_o.status = s2_status;
  end

  // Log a violation as its error response leaves
  assign viol_valid_o = s2_error && err_ready_i && !s2_q.dec_err;
  assign viol_o.write = s2_is_write;
  assign viol_o.subch = s2_q.subch;
  assign viol_o.line  = s2_q.line;

`ifndef SYNTHESIS
  a_err_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      err_valid_o && !err_ready_i |=> flush_i || (err_valid_o && $stable(
      err_o
  )));
  a_one_outcome :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(err_valid_o && s2_alloc));
  a_alloc_offer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      q_push_o |-> trk_offer_valid_i && q_ready_all[q_subch_o]);
  a_subch_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s2_valid_q && !s2_q.dec_err |-> 32'(s2_q.subch) < Cfg.NumSubch);
  a_no_data_on_error :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      trk_take_o |-> s2_allowed && !s2_q.dec_err && !s2_stale);
  a_flush_no_take :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_i |-> !trk_take_o && !err_valid_o);
  a_write_needs_rw :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      trk_take_o && s2_is_write |-> s2_perm == HF_PERM_RW);
  a_revoke_blocks :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      revoke_valid_i && s2_valid_q && revoke_ext_i == s2_ext |-> !trk_take_o);
  a_viol_is_error :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      viol_valid_o |-> err_valid_o && err_o.status == HF_ST_PERM_ERR);
  a_wait_floor :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_back_i && !s2_alloc |-> waiting_q != '0);
  a_wait_max :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(waiting_q) <= Cfg.TrkHostMax);
  // A host that was not open takes no entry beyond its reserved ones
  a_closed_reserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(waiting_q) >= Cfg.TrkReserved && !$past(
      rsp_open_i
  ) |-> !trk_take_o);
  a_ctrl_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {
        in_valid_i,
        flush_i,
        perm_wr_valid_i,
        revoke_valid_i,
        trk_offer_valid_i,
        err_ready_i,
        rsp_back_i,
        rsp_open_i
      }
  ));
`endif

endmodule
