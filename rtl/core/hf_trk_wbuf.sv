// Tracker write buffer

module hf_trk_wbuf
  import hf_pkg::*;
#(
    parameter hf_cfg_t Cfg = HF_CFG_DEFAULT,
    localparam int unsigned Banks = Cfg.TrkBanks,
    localparam int unsigned BankDepth = Cfg.TrkEntries / Cfg.TrkBanks,
    localparam int unsigned IndexW = $clog2(BankDepth)
) (
    input logic clk_i,
    input logic rst_ni,

    // Entry writes, one per bank
    input logic [Banks-1:0]                wr_valid_i,
    input logic [Banks-1:0][   IndexW-1:0] wr_index_i,
    input logic [Banks-1:0][HF_DATA_W-1:0] wr_data_i,
    input logic [Banks-1:0][HF_MASK_W-1:0] wr_mask_i,

    // Reads per subchannel
    input  logic [Cfg.NumSubch-1:0][          1:0]                 rd_req_i,
    input  logic [Cfg.NumSubch-1:0][          1:0][HF_ENTRY_W-1:0] rd_entry_i,
    output logic [Cfg.NumSubch-1:0][          1:0]                 rd_gnt_o,
    output logic [Cfg.NumSubch-1:0]                                rd_valid_o,
    output logic [Cfg.NumSubch-1:0]                                rd_src_o,
    output logic [Cfg.NumSubch-1:0][HF_DATA_W-1:0]                 rd_data_o,
    output logic [Cfg.NumSubch-1:0][HF_MASK_W-1:0]                 rd_mask_o
);

  localparam int unsigned NumSubch = Cfg.NumSubch;
  localparam int unsigned BankW = $clog2(Banks);
  localparam int unsigned SubchW = (NumSubch > 1) ? $clog2(NumSubch) : 1;
  localparam int unsigned WordW = HF_DATA_W + HF_MASK_W;

  // Request of each subchannel
  logic [NumSubch-1:0] req_any;
  logic [NumSubch-1:0] req_src;
  logic [NumSubch-1:0][HF_ENTRY_W-1:0] req_entry;
  logic [NumSubch-1:0][BankW-1:0] req_bank;
  logic [NumSubch-1:0][IndexW-1:0] req_index;
  logic [NumSubch-1:0] granted;

  // Bank arbitration
  logic [Banks-1:0][NumSubch-1:0] bank_req;
  logic [Banks-1:0][NumSubch-1:0] bank_gnt;
  logic [Banks-1:0][SubchW-1:0] bank_gnt_idx;
  logic [Banks-1:0] bank_read;
  logic [Banks-1:0][IndexW-1:0] bank_raddr;
  logic [Banks-1:0][WordW-1:0] bank_rdata;

  // Return pipeline
  logic [NumSubch-1:0] stage_valid_q;
  logic [NumSubch-1:0] stage_src_q;
  logic [NumSubch-1:0][BankW-1:0] stage_bank_q;
  logic [NumSubch-1:0] out_valid_q;
  logic [NumSubch-1:0] out_src_q;
  logic [NumSubch-1:0][WordW-1:0] out_word_q;

  // Let source 1 win inside a subchannel
  always_comb begin
    for (int unsigned s = 0; s < NumSubch; s++) begin
      req_any[s]   = |rd_req_i[s];
      req_src[s]   = rd_req_i[s][1];
      req_entry[s] = req_src[s] ? rd_entry_i[s][1] : rd_entry_i[s][0];
      req_bank[s]  = req_entry[s][IndexW+:BankW];
      req_index[s] = req_entry[s][IndexW-1:0];
    end
  end

  // Route each request to its bank
  always_comb begin
    bank_req = '0;
    for (int unsigned b = 0; b < Banks; b++) begin
      for (int unsigned s = 0; s < NumSubch; s++) begin
        bank_req[b][s] = req_any[s] && req_bank[s] == BankW'(b);
      end
    end
  end

  for (genvar b = 0; b < Banks; b++) begin : gen_bank
    hf_rr_arb #(
        .N(NumSubch)
    ) u_arb (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .req_i    (bank_req[b]),
        .take_i   (bank_read[b]),
        .gnt_o    (bank_gnt[b]),
        .gnt_idx_o(bank_gnt_idx[b]),
        .valid_o  (bank_read[b])
    );

    assign bank_raddr[b] = req_index[bank_gnt_idx[b]];

    hf_ram_1r1w #(
        .Depth(BankDepth),
        .Width(WordW)
    ) u_ram (
        .clk_i  (clk_i),
        .we_i   (wr_valid_i[b]),
        .waddr_i(wr_index_i[b]),
        .wdata_i({wr_mask_i[b], wr_data_i[b]}),
        .wmask_i('1),
        .re_i   (bank_read[b]),
        .raddr_i(bank_raddr[b]),
        .rdata_o(bank_rdata[b])
    );
  end

  // Collect the grants of each subchannel
  always_comb begin
    granted = '0;
    for (int unsigned b = 0; b < Banks; b++) begin
      granted = granted | bank_gnt[b];
    end
    for (int unsigned s = 0; s < NumSubch; s++) begin
      rd_gnt_o[s][1] = granted[s] && req_src[s];
      rd_gnt_o[s][0] = granted[s] && !req_src[s];
    end
  end

  // Track each grant until its data leaves
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
      stage_src_q   <= '0;
      stage_bank_q  <= '0;
      out_valid_q   <= '0;
      out_src_q     <= '0;
    end else begin
      stage_valid_q <= granted;
      stage_src_q   <= req_src;
      stage_bank_q  <= req_bank;
      out_valid_q   <= stage_valid_q;
      out_src_q     <= stage_src_q;
    end
  end

  // Register the bank word of each subchannel, data is not reset
  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < NumSubch; s++) begin
      if (stage_valid_q[s]) out_word_q[s] <= bank_rdata[stage_bank_q[s]];
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < NumSubch; s++) begin
      rd_valid_o[s] = out_valid_q[s];
      rd_src_o[s]   = out_src_q[s];
      rd_data_o[s]  = out_word_q[s][HF_DATA_W-1:0];
      rd_mask_o[s]  = out_word_q[s][HF_DATA_W+:HF_MASK_W];
    end
  end

`ifndef SYNTHESIS
  a_one_read_per_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
      granted
  ) == $countones(
      bank_read
  ));

  for (genvar b = 0; b < Banks; b++) begin : gen_bank_sva
    a_bank_gnt_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(bank_gnt[b]));
    a_bank_gnt_req :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (bank_gnt[b] & ~bank_req[b]) == '0);
  end

  for (genvar s = 0; s < NumSubch; s++) begin : gen_subch_sva
    a_subch_gnt_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(rd_gnt_o[s]));
    a_gnt_req :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (rd_gnt_o[s] & ~rd_req_i[s]) == '0);
    a_src1_first :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rd_req_i[s][1] |-> !rd_gnt_o[s][0]);
    a_entry_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     req_any[s] |-> {1'b0, req_entry[s]} < (HF_ENTRY_W + 1)'(Cfg.TrkEntries));
    a_data_two_after :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
        rst_ni, 2
    ) && $past(
        rst_ni
    ) |-> rd_valid_o[s] == $past(
        granted[s], 2
    ));
  end
`endif

endmodule
