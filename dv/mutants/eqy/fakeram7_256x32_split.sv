// Macro model split for equivalence proofs

// The same macro as a black-box array and its read register. Both halves see
// identical ports in the two designs of a proof, so the array is shared and
// only the read register has to be proved.
module fakeram7_256x32 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [31:0] wd_in,
    output logic [31:0] rd_out
);

  logic array_we;
  logic [31:0] array_rd;

  assign array_we = ce_in && we_in;

  hf_eqy_array_256x32 u_array (
      .clk    (clk),
      .we_in  (array_we),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (array_rd)
  );

  // Load the word on a read, hold it otherwise
  always_ff @(posedge clk) begin
    if (ce_in && !we_in) rd_out <= array_rd;
  end

endmodule

// Array with a combinational read of the addressed word
module hf_eqy_array_256x32 (
    input  logic        clk,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [31:0] wd_in,
    output logic [31:0] rd_out
);
endmodule
