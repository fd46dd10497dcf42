// Poison list of uncorrectable lines

module hf_err_poison
  import hf_pkg::*;
#(
    parameter hf_cfg_t Cfg = HF_CFG_DEFAULT,
    localparam int unsigned Depth = Cfg.PoisonDepth,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic clk_i,
    // Reset is both the flop reset and the assertion disable
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input  logic                     ins_i,
    input  logic [   HF_SUBCH_W-1:0] ins_subch_i,
    input  logic [HF_SUB_LINE_W-1:0] ins_line_i,
    output logic                     fill_o,

    output logic [CountW-1:0] count_o,
    output logic              full_o,

    // Indirect reads of POISON_LINE and POISON_INFO
    input  logic        stat_rd_i,
    input  logic        stat_info_i,
    input  logic [ 8:0] stat_idx_i,
    output logic [31:0] stat_data_o
);

  localparam int unsigned AddrW = $clog2(Depth);
  localparam int unsigned EntryW = HF_SUBCH_W + HF_SUB_LINE_W;

  logic [CountW-1:0] count_q;
  logic last_valid_q;
  logic [HF_SUBCH_W-1:0] last_subch_q;
  logic [HF_SUB_LINE_W-1:0] last_line_q;
  logic repeat_line;
  logic write;

  logic stat_in_range;
  logic stat_valid_q;
  logic stat_info_q;
  logic [EntryW-1:0] rdata;

  assign full_o = count_q == CountW'(Depth);
  assign count_o = count_q;

  // Drop a repeat of the line entered last, the only check without a search
  assign repeat_line = last_valid_q && last_subch_q == ins_subch_i && last_line_q == ins_line_i;
  assign write = ins_i && !full_o && !repeat_line;
  assign fill_o = write && count_q == CountW'(Depth - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q      <= '0;
      last_valid_q <= 1'b0;
      last_subch_q <= '0;
      last_line_q  <= '0;
    end else if (write) begin
      count_q      <= count_q + CountW'(1);
      last_valid_q <= 1'b1;
      last_subch_q <= ins_subch_i;
      last_line_q  <= ins_line_i;
    end
  end

  assign stat_in_range = {1'b0, stat_idx_i} < 10'(Depth);

  hf_ram_1r1w #(
      .Depth(Depth),
      .Width(EntryW)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (write),
      .waddr_i(count_q[AddrW-1:0]),
      .wdata_i({ins_subch_i, ins_line_i}),
      .wmask_i('1),
      .re_i   (stat_rd_i && stat_in_range),
      .raddr_i(stat_idx_i[AddrW-1:0]),
      .rdata_o(rdata)
  );

  // Entries at or above the count read as invalid
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_valid_q <= 1'b0;
      stat_info_q  <= 1'b0;
    end else begin
      stat_valid_q <= stat_rd_i && stat_in_range && {1'b0, stat_idx_i} < 10'(count_q);
      stat_info_q  <= stat_info_i;
    end
  end

  always_comb begin
    stat_data_o = '0;
    if (stat_valid_q) begin
      if (stat_info_q) begin
        stat_data_o[31] = 1'b1;
        stat_data_o[HF_SUBCH_W-1:0] = rdata[EntryW-1:HF_SUB_LINE_W];
      end else begin
        stat_data_o = rdata[HF_SUB_LINE_W-1:0];
      end
    end
  end

`ifndef SYNTHESIS
  a_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= CountW'(Depth));
  a_full_sticky :
  assert property (@(posedge clk_i) disable iff (!rst_ni) full_o |=> full_o);
  a_fill_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_o |=> full_o && !fill_o);
  a_count_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q == $past(
      count_q
  ) + CountW'($past(
      write
  )));
`endif

endmodule
