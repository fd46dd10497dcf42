// Device counters, leaky buckets and failed-device table

module hf_err_count
  import hf_pkg::*;
#(
    parameter hf_cfg_t Cfg = HF_CFG_DEFAULT,
    localparam int unsigned Devices = Cfg.NumSubch * HF_RANKS * HF_DEVICES,
    localparam int unsigned AddrW = $clog2(Devices)
) (
    input logic clk_i,
    // Reset is both the flop reset and the assertion disable
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic [HF_BUCKET_W-1:0] bucket_threshold_i,
    input logic [HF_PERIOD_W-1:0] leak_period_i,
    input logic                   spare_en_i,

    // Updates from the dispatcher
    input  logic                    upd_want_i,
    output logic                    upd_ready_o,
    input  logic                    upd_valid_i,
    input  logic [       AddrW-1:0] upd_addr_i,
    input  logic [  HF_SUBCH_W-1:0] upd_subch_i,
    input  logic [   HF_RANK_W-1:0] upd_rank_i,
    input  logic [    HF_DEV_W-1:0] upd_dev_i,
    input  logic                    upd_uncorr_i,
    input  logic [HF_DEV_CNT_W-1:0] upd_count_i,
    input  logic                    upd_no_bucket_i,

    // Indirect reads of DEV_CORR and DEV_UNCORR
    input  logic        stat_rd_i,
    input  logic        stat_uncorr_i,
    input  logic [ 8:0] stat_idx_i,
    output logic [31:0] stat_data_o,

    // Marking events, one per cycle at most
    output logic      mark_busy_o,
    output logic      mark_valid_o,
    output hf_event_t mark_event_o,

    output logic [Cfg.NumSubch-1:0][HF_RANKS-1:0]               failed_o,
    output logic [Cfg.NumSubch-1:0][HF_RANKS-1:0][HF_DEV_W-1:0] failed_dev_o,

    output logic          spare_valid_o,
    output hf_spare_req_t spare_o,
    input  logic          spare_ready_i
);

  localparam int unsigned Ranks = Cfg.NumSubch * HF_RANKS;
  localparam int unsigned RankIdxW = $clog2(Ranks);
  localparam logic [AddrW-1:0] LastAddr = AddrW'(Devices - 1);
  localparam logic [HF_BUCKET_W-1:0] CountMax = '1;

  typedef enum logic [1:0] {
    OpClear  = 2'd0,
    OpCorr   = 2'd1,
    OpUncorr = 2'd2,
    OpLeak   = 2'd3
  } op_e;

  // Every device of a rank takes the same uncorrectable count, so the count is
  // kept once per rank in flops, and an uncorrectable line is one update.
  typedef struct packed {
    logic [HF_BUCKET_W-1:0] bucket;
    logic [HF_BUCKET_W-1:0] corr;
  } word_t;

  localparam int unsigned WordW = $bits(word_t);

  typedef struct packed {
    op_e                     op;
    logic [AddrW-1:0]        addr;
    logic [HF_SUBCH_W-1:0]   subch;
    logic [HF_RANK_W-1:0]    rank;
    logic [HF_DEV_W-1:0]     dev;
    logic [HF_DEV_CNT_W-1:0] count;
    logic                    no_bucket;
  } upd_t;

  // Clearing after reset
  logic init_q;
  logic [AddrW-1:0] init_addr_q;

  // Leak timer and sweep
  logic [HF_PERIOD_W-1:0] period_count_q;
  logic leak_tick;
  logic sweep_active_q;
  logic sweep_pending_q;
  logic sweep_stepped_q;
  logic [AddrW-1:0] sweep_addr_q;
  logic sweep_take;

  // Pipeline
  upd_t u0;
  logic u0_valid;
  logic u1_valid_q;
  upd_t u1_q;
  word_t u1_old;
  word_t u1_new;
  logic u1_raised;
  logic wr_valid_q;
  logic [AddrW-1:0] wr_addr_q;
  word_t wr_word_q;
  word_t ram_rdata;
  logic ram_re;
  logic [AddrW-1:0] ram_raddr;

  logic u2_valid_q;
  logic [HF_SUBCH_W-1:0] u2_subch_q;
  logic [HF_RANK_W-1:0] u2_rank_q;
  logic [HF_DEV_W-1:0] u2_dev_q;
  logic [HF_BUCKET_W-1:0] u2_old_q;
  logic [HF_BUCKET_W-1:0] u2_new_q;
  logic u2_over;
  logic u2_cross;
  logic u2_rank_failed;
  logic [HF_DEV_W-1:0] u2_rank_dev;
  logic u2_mark;
  logic u2_refuse;

  // Uncorrectable counts per rank
  logic [Ranks-1:0][HF_BUCKET_W-1:0] rank_uncorr_q;
  logic [RankIdxW-1:0] u1_rank_idx;

  // Indirect read
  logic stat_in_range;
  logic stat_valid_q;
  logic stat_uncorr_q;
  logic [RankIdxW-1:0] stat_rank;
  logic [RankIdxW-1:0] stat_rank_q;

  // Failed-device table and sparing requests
  logic [Ranks-1:0] failed_q;
  logic [Ranks-1:0][HF_DEV_W-1:0] failed_dev_q;
  logic [Ranks-1:0] spare_pending_q;
  logic [Ranks-1:0] spare_pending_d;
  logic spare_next_valid;
  logic [RankIdxW-1:0] spare_next_idx;
  logic [Ranks-1:0] spare_next_onehot;
  logic spare_load;
  logic [RankIdxW-1:0] u2_rank_idx;

  logic mark_valid_q;
  hf_event_t mark_event_q;

  function automatic logic [HF_BUCKET_W-1:0] add_sat(logic [HF_BUCKET_W-1:0] value,
                                                     logic [HF_DEV_CNT_W-1:0] inc);
    logic [HF_BUCKET_W:0] sum;
    sum = {1'b0, value} + (HF_BUCKET_W + 1)'(inc);
    return sum[HF_BUCKET_W] ? CountMax : sum[HF_BUCKET_W-1:0];
  endfunction

  // Clear every word after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_q      <= 1'b1;
      init_addr_q <= '0;
    end else if (init_q) begin
      init_addr_q <= init_addr_q + AddrW'(1);
      if (init_addr_q == LastAddr) init_q <= 1'b0;
    end
  end

  // Count leak periods, zero turns the leak off
  assign leak_tick = leak_period_i != '0 && period_count_q >= leak_period_i - HF_PERIOD_W'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      period_count_q <= '0;
    end else if (leak_period_i == '0 || leak_tick) begin
      period_count_q <= '0;
    end else begin
      period_count_q <= period_count_q + HF_PERIOD_W'(1);
    end
  end

  // The sweep steals a slot when the dispatcher has none to issue, and at
  // least every second cycle while it runs, so a record storm cannot stop it.
  assign sweep_take = sweep_active_q && !init_q && !stat_rd_i && (!sweep_stepped_q || !upd_want_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_active_q  <= 1'b0;
      sweep_pending_q <= 1'b0;
      sweep_stepped_q <= 1'b0;
      sweep_addr_q    <= '0;
    end else begin
      sweep_stepped_q <= sweep_take;
      if (sweep_take) begin
        sweep_addr_q <= sweep_addr_q + AddrW'(1);
      end
      if (sweep_take && sweep_addr_q == LastAddr) begin
        sweep_active_q  <= sweep_pending_q || leak_tick;
        sweep_pending_q <= sweep_pending_q && leak_tick;
        sweep_addr_q    <= '0;
      end else if (leak_tick) begin
        sweep_active_q  <= 1'b1;
        sweep_pending_q <= sweep_active_q;
      end
    end
  end

  // Pick the operation of this cycle
  assign upd_ready_o = !init_q && !stat_rd_i && !sweep_take;

  always_comb begin
    u0           = '0;
    u0_valid     = 1'b0;
    u0.op        = OpClear;
    u0.subch     = upd_subch_i;
    u0.rank      = upd_rank_i;
    u0.dev       = upd_dev_i;
    u0.count     = upd_count_i;
    u0.no_bucket = upd_no_bucket_i;
    if (init_q) begin
      u0_valid = 1'b1;
      u0.addr  = init_addr_q;
    end else if (sweep_take) begin
      u0_valid = 1'b1;
      u0.op    = OpLeak;
      u0.addr  = sweep_addr_q;
    end else if (upd_valid_i && upd_ready_o) begin
      u0_valid = 1'b1;
      u0.op    = upd_uncorr_i ? OpUncorr : OpCorr;
      u0.addr  = upd_addr_i;
    end
  end

  // Share the read port with indirect reads
  assign stat_in_range = {1'b0, stat_idx_i} < 10'(Devices);
  assign ram_re = (stat_rd_i && stat_in_range && !init_q) ||
                  (u0_valid && u0.op != OpClear && u0.op != OpUncorr);
  assign ram_raddr = stat_rd_i ? stat_idx_i[AddrW-1:0] : u0.addr;

  hf_ram_1r1w #(
      .Depth(Devices),
      .Width(WordW)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (u1_valid_q && u1_q.op != OpUncorr),
      .waddr_i(u1_q.addr),
      .wdata_i(u1_new),
      .wmask_i('1),
      .re_i   (ram_re),
      .raddr_i(ram_raddr),
      .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      u1_valid_q    <= 1'b0;
      stat_valid_q  <= 1'b0;
      stat_uncorr_q <= 1'b0;
    end else begin
      u1_valid_q    <= u0_valid;
      stat_valid_q  <= stat_rd_i && stat_in_range && !init_q;
      stat_uncorr_q <= stat_uncorr_i;
    end
  end

  // Find the rank of a device index as index / 10, by a multiply and shift that is
  // exact below 1,029
  assign stat_rank = RankIdxW'((20'(stat_idx_i) * 20'd205) >> 11);

  always_ff @(posedge clk_i) begin
    if (stat_rd_i) stat_rank_q <= stat_rank;
  end

  always_ff @(posedge clk_i) begin
    if (u0_valid) u1_q <= u0;
  end

  // A read in the cycle of a write to the same word returns the old word,
  // so the word written in the previous cycle is forwarded.
  assign u1_old = (wr_valid_q && wr_addr_q == u1_q.addr) ? wr_word_q : ram_rdata;

  // Apply the operation
  always_comb begin
    u1_new    = u1_old;
    u1_raised = 1'b0;
    case (u1_q.op)
      OpClear:  u1_new = '0;
      OpCorr: begin
        u1_new.corr = add_sat(u1_old.corr, u1_q.count);
        if (!u1_q.no_bucket) begin
          u1_new.bucket = add_sat(u1_old.bucket, u1_q.count);
          u1_raised     = 1'b1;
        end
      end
      OpUncorr: u1_new = u1_old;
      default: begin
        if (u1_old.bucket != '0) u1_new.bucket = u1_old.bucket - HF_BUCKET_W'(1);
      end
    endcase
  end

  // Count an uncorrectable line of the rank
  assign u1_rank_idx = RankIdxW'({u1_q.subch, u1_q.rank});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rank_uncorr_q <= '0;
    end else if (u1_valid_q && u1_q.op == OpUncorr) begin
      rank_uncorr_q[u1_rank_idx] <= add_sat(rank_uncorr_q[u1_rank_idx], HF_DEV_CNT_W'(1));
    end
  end

  // Keep the last write for forwarding
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_q <= 1'b0;
      u2_valid_q <= 1'b0;
    end else begin
      wr_valid_q <= u1_valid_q && u1_q.op != OpUncorr;
      u2_valid_q <= u1_valid_q && u1_raised;
    end
  end

  always_ff @(posedge clk_i) begin
    if (u1_valid_q && u1_q.op != OpUncorr) begin
      wr_addr_q <= u1_q.addr;
      wr_word_q <= u1_new;
    end
    if (u1_valid_q && u1_raised) begin
      u2_subch_q <= u1_q.subch;
      u2_rank_q  <= u1_q.rank;
      u2_dev_q   <= u1_q.dev;
      u2_old_q   <= u1_old.bucket;
      u2_new_q   <= u1_new.bucket;
    end
  end

  // Mark the device or refuse it
  assign u2_rank_idx = RankIdxW'({u2_subch_q, u2_rank_q});
  assign u2_rank_failed = failed_q[u2_rank_idx];
  assign u2_rank_dev = failed_dev_q[u2_rank_idx];
  assign u2_over = u2_new_q > bucket_threshold_i;
  assign u2_cross = u2_over && u2_old_q <= bucket_threshold_i;
  assign u2_mark = u2_valid_q && u2_over && !u2_rank_failed;
  assign u2_refuse = u2_valid_q && u2_cross && u2_rank_failed && u2_rank_dev != u2_dev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      failed_q     <= '0;
      failed_dev_q <= '0;
      mark_valid_q <= 1'b0;
    end else begin
      mark_valid_q <= u2_mark || u2_refuse;
      if (u2_mark) begin
        failed_q[u2_rank_idx]     <= 1'b1;
        failed_dev_q[u2_rank_idx] <= u2_dev_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (u2_mark || u2_refuse) begin
      mark_event_q.kind  <= u2_mark ? HF_EV_DEV_FAILED : HF_EV_DEV_REFUSED;
      mark_event_q.subch <= u2_subch_q;
      mark_event_q.rank  <= u2_rank_q;
      mark_event_q.dev   <= u2_dev_q;
      mark_event_q.hosts <= '0;
      mark_event_q.info  <= HF_EVENT_INFO_W'(u2_new_q);
    end
  end

  // A marking event can still follow an update in flight
  assign mark_busy_o  = (u1_valid_q && u1_q.op == OpCorr) || u2_valid_q || mark_valid_q;
  assign mark_valid_o = mark_valid_q;
  assign mark_event_o = mark_event_q;
  assign failed_o     = failed_q;
  assign failed_dev_o = failed_dev_q;

  // Queue sparing requests per rank
  hf_ffs #(
      .W(Ranks)
  ) u_spare_ffs (
      .in_i    (spare_pending_q),
      .valid_o (spare_next_valid),
      .idx_o   (spare_next_idx),
      .onehot_o(spare_next_onehot)
  );

  assign spare_load = spare_next_valid && (!spare_valid_o || spare_ready_i);

  always_comb begin
    spare_pending_d = spare_pending_q;
    if (spare_load) spare_pending_d = spare_pending_d & ~spare_next_onehot;
    if (u2_mark && spare_en_i) spare_pending_d[u2_rank_idx] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spare_pending_q <= '0;
      spare_valid_o   <= 1'b0;
      spare_o         <= '0;
    end else begin
      spare_pending_q <= spare_pending_d;
      if (spare_load) begin
        spare_valid_o <= 1'b1;
        spare_o.subch <= HF_SUBCH_W'(spare_next_idx[RankIdxW-1:HF_RANK_W]);
        spare_o.rank  <= spare_next_idx[HF_RANK_W-1:0];
        spare_o.dev   <= failed_dev_q[spare_next_idx];
      end else if (spare_ready_i) begin
        spare_valid_o <= 1'b0;
      end
    end
  end

  // Return the counts of an indirect read
  always_comb begin
    stat_data_o = '0;
    if (stat_valid_q) begin
      stat_data_o = stat_uncorr_q ? {ram_rdata.bucket, rank_uncorr_q[stat_rank_q]} :
                                    {16'h0, ram_rdata.corr};
    end
  end

`ifndef SYNTHESIS
  logic [RankIdxW-1:0] mark_rank_idx;
  assign mark_rank_idx = RankIdxW'({mark_event_q.subch, mark_event_q.rank});

  a_upd_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) upd_valid_i |-> upd_ready_o);
  a_upd_addr :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   upd_valid_i |-> {1'b0, upd_addr_i} <= {1'b0, LastAddr});
  a_upd_dev :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   upd_valid_i |-> upd_dev_i < HF_DEV_W'(HF_DEVICES));
  a_upd_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   upd_valid_i && !upd_uncorr_i |-> upd_count_i != '0);
  a_sweep_addr :
  assert property (@(posedge clk_i) disable iff (!rst_ni) {1'b0, sweep_addr_q} <= {1'b0, LastAddr});
  a_sweep_share :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   sweep_active_q && !init_q && !stat_rd_i && !sweep_stepped_q |-> sweep_take);
  a_mark_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) u2_mark |-> !u2_refuse);
  a_failed_dev :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   u2_mark |=> failed_q[mark_rank_idx] && failed_dev_q[mark_rank_idx] == mark_event_q.dev);
  a_failed_sticky :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ($past(failed_q) & ~failed_q) == '0);
  a_spare_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   spare_valid_o && !spare_ready_i |=> spare_valid_o && $stable(
      spare_o
  ));
  a_spare_failed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) spare_valid_o |-> failed_q[RankIdxW'({
    spare_o.subch, spare_o.rank
  })]);
`endif

endmodule
