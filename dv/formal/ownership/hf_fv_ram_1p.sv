// One-port RAM model for proofs

module hf_ram_1p #(
    parameter  int unsigned Depth = 256,
    parameter  int unsigned Width = 64,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

  // Only the watched word is stored. A read of any other word returns a free
  // value, which covers every content that word can hold.
  localparam logic [AddrW-1:0] WatchAddr = '0;

  logic [Width-1:0] word_q;
  logic [Width-1:0] rdata_q;
  logic [Width-1:0] other_word;

  // Keep the watched word, read it or a free value
  always_ff @(posedge clk_i) begin
    if (req_i && we_i && addr_i == WatchAddr) word_q <= wdata_i;
    if (req_i && !we_i) rdata_q <= (addr_i == WatchAddr) ? word_q : other_word;
  end

  assign rdata_o = rdata_q;

endmodule
