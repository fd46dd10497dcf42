// Gate-level reset check from X

`timescale 1ns / 1ps

module hf_gate_xreset_tb;

  localparam int ResetCycles = 10;
  localparam int CheckCycles = 4000;
  localparam int ApbReadAt = 3000;

  // Port widths of the synthesized top, taken from its netlist
  localparam int NumHosts = `HF_GATE_W_host_req_valid_i;
  localparam int NumSubch = `HF_GATE_W_axi_aw_valid_o;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b1;

  // Inputs held idle and known
  logic [NumHosts-1:0] host_req_valid_i = '0;
  logic [`HF_GATE_W_host_req_i-1:0] host_req_i = '0;
  logic [NumHosts-1:0] host_rsp_credit_i = '0;
  logic [NumHosts-1:0] host_port_rst_i = '0;
  logic [NumSubch-1:0] axi_aw_ready_i = '1;
  logic [NumSubch-1:0] axi_w_ready_i = '1;
  logic [NumSubch-1:0] axi_b_valid_i = '0;
  logic [`HF_GATE_W_axi_b_i-1:0] axi_b_i = '0;
  logic [NumSubch-1:0] axi_ar_ready_i = '1;
  logic [NumSubch-1:0] axi_r_valid_i = '0;
  logic [`HF_GATE_W_axi_r_i-1:0] axi_r_i = '0;
  logic apb_psel_i = 1'b0;
  logic apb_penable_i = 1'b0;
  logic apb_pwrite_i = 1'b0;
  logic [`HF_GATE_W_apb_paddr_i-1:0] apb_paddr_i = '0;
  logic [`HF_GATE_W_apb_pwdata_i-1:0] apb_pwdata_i = '0;
  logic msi_ready_i = 1'b1;

  // Outputs
  logic [NumHosts-1:0] host_req_credit_o;
  logic [NumHosts-1:0] host_rsp_valid_o;
  logic [`HF_GATE_W_host_rsp_o-1:0] host_rsp_o;
  logic [NumHosts-1:0] host_fatal_o;
  logic [NumHosts-1:0] host_port_rst_done_o;
  logic [NumSubch-1:0] axi_aw_valid_o;
  logic [`HF_GATE_W_axi_aw_o-1:0] axi_aw_o;
  logic [NumSubch-1:0] axi_w_valid_o;
  logic [`HF_GATE_W_axi_w_o-1:0] axi_w_o;
  logic [NumSubch-1:0] axi_b_ready_o;
  logic [NumSubch-1:0] axi_ar_valid_o;
  logic [`HF_GATE_W_axi_ar_o-1:0] axi_ar_o;
  logic [NumSubch-1:0] axi_r_ready_o;
  logic [`HF_GATE_W_apb_prdata_o-1:0] apb_prdata_o;
  logic apb_pready_o;
  logic apb_pslverr_o;
  logic msi_valid_o;
  logic [`HF_GATE_W_msi_data_o-1:0] msi_data_o;

  hf_pmc_pnr_top u_dut (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .host_req_valid_i    (host_req_valid_i),
      .host_req_i          (host_req_i),
      .host_req_credit_o   (host_req_credit_o),
      .host_rsp_valid_o    (host_rsp_valid_o),
      .host_rsp_o          (host_rsp_o),
      .host_rsp_credit_i   (host_rsp_credit_i),
      .host_fatal_o        (host_fatal_o),
      .host_port_rst_i     (host_port_rst_i),
      .host_port_rst_done_o(host_port_rst_done_o),
      .axi_aw_valid_o      (axi_aw_valid_o),
      .axi_aw_o            (axi_aw_o),
      .axi_aw_ready_i      (axi_aw_ready_i),
      .axi_w_valid_o       (axi_w_valid_o),
      .axi_w_o             (axi_w_o),
      .axi_w_ready_i       (axi_w_ready_i),
      .axi_b_valid_i       (axi_b_valid_i),
      .axi_b_i             (axi_b_i),
      .axi_b_ready_o       (axi_b_ready_o),
      .axi_ar_valid_o      (axi_ar_valid_o),
      .axi_ar_o            (axi_ar_o),
      .axi_ar_ready_i      (axi_ar_ready_i),
      .axi_r_valid_i       (axi_r_valid_i),
      .axi_r_i             (axi_r_i),
      .axi_r_ready_o       (axi_r_ready_o),
      .apb_psel_i          (apb_psel_i),
      .apb_penable_i       (apb_penable_i),
      .apb_pwrite_i        (apb_pwrite_i),
      .apb_paddr_i         (apb_paddr_i),
      .apb_pwdata_i        (apb_pwdata_i),
      .apb_prdata_o        (apb_prdata_o),
      .apb_pready_o        (apb_pready_o),
      .apb_pslverr_o       (apb_pslverr_o),
      .msi_valid_o         (msi_valid_o),
      .msi_data_o          (msi_data_o),
      .msi_ready_i         (msi_ready_i)
  );

  always #1.1765 clk_i = !clk_i;

  int passed = 0;
  int failed = 0;
  int cycle = 0;
  bit checking = 1'b0;

  // Check one control output, one bit per host or subchannel
  task automatic check_known(input string name, input logic [7:0] value, input int width);
    for (int i = 0; i < width; i++) begin
      if (value[i] !== 1'b0 && value[i] !== 1'b1) begin
        if (failed < 20) begin
          $display("gate_xreset: cycle %0d: %s[%0d] is %b", cycle, name, i, value[i]);
        end
        failed++;
      end else begin
        passed++;
      end
    end
  endtask

  // Sample every control output between clock edges
  always @(negedge clk_i) begin
    if (checking) begin
      check_known("host_req_credit_o", 8'(host_req_credit_o), NumHosts);
      check_known("host_rsp_valid_o", 8'(host_rsp_valid_o), NumHosts);
      check_known("host_fatal_o", 8'(host_fatal_o), NumHosts);
      check_known("host_port_rst_done_o", 8'(host_port_rst_done_o), NumHosts);
      check_known("axi_aw_valid_o", 8'(axi_aw_valid_o), NumSubch);
      check_known("axi_w_valid_o", 8'(axi_w_valid_o), NumSubch);
      check_known("axi_b_ready_o", 8'(axi_b_ready_o), NumSubch);
      check_known("axi_ar_valid_o", 8'(axi_ar_valid_o), NumSubch);
      check_known("axi_r_ready_o", 8'(axi_r_ready_o), NumSubch);
      check_known("apb_pready_o", 8'(apb_pready_o), 1);
      check_known("apb_pslverr_o", 8'(apb_pslverr_o), 1);
      check_known("msi_valid_o", 8'(msi_valid_o), 1);
      cycle++;

      // Report progress, the netlist simulates at a few cycles a second
      if (cycle % 250 == 0) begin
        $display("gate_xreset: cycle %0d, %0d checks passed, %0d failed", cycle, passed, failed);
        $fflush();
      end
    end
  end

  int unknown_before;

  // Count the unknown bits of the control outputs
  function automatic int count_unknown();
    logic [8*12-1:0] outputs;
    int unknown = 0;
    outputs = {8'(host_req_credit_o), 8'(host_rsp_valid_o), 8'(host_fatal_o), 8'(host_port_rst_done_o),
               8'(axi_aw_valid_o), 8'(axi_w_valid_o), 8'(axi_b_ready_o), 8'(axi_ar_valid_o),
               8'(axi_r_ready_o), 8'(apb_pready_o), 8'(apb_pslverr_o), 8'(msi_valid_o)};
    for (int i = 0; i < $bits(outputs); i++) begin
      if (outputs[i] !== 1'b0 && outputs[i] !== 1'b1) begin
        unknown++;
      end
    end
    return unknown;
  endfunction

  logic [NumHosts-1:0] credit_seen = '0;

  // Note the hosts that get a request credit
  always @(posedge clk_i) begin
    if (checking) begin
      for (int h = 0; h < NumHosts; h++) begin
        if (host_req_credit_o[h] === 1'b1) begin
          credit_seen[h] = 1'b1;
        end
      end
    end
  end

  initial begin
    $display("gate_xreset: every flop starts at X");
    $fflush();
    repeat (3) @(posedge clk_i);

    // Confirm that the outputs start unknown, so the check below can fail
    #0.3 unknown_before = count_unknown();
    $display("gate_xreset: %0d control output bits unknown before reset", unknown_before);
    if (unknown_before == 0) begin
      $display("gate_xreset: no control output is unknown before reset, the netlist did not start from X");
      failed++;
    end

    // Assert reset without a clock edge, then hold it
    #0.3 rst_ni = 1'b0;
    repeat (ResetCycles) @(posedge clk_i);
    #0.3 rst_ni = 1'b1;
    checking = 1'b1;
    $display("gate_xreset: reset released, checking 12 control outputs every cycle");
    $fflush();

    // Read the first register once the pool map has loaded
    repeat (ApbReadAt) @(posedge clk_i);
    #0.3 apb_psel_i = 1'b1;
    @(posedge clk_i);
    #0.3 apb_penable_i = 1'b1;
    @(posedge clk_i);
    for (int wait_cycles = 0; wait_cycles < 16 && apb_pready_o === 1'b0; wait_cycles++) begin
      @(posedge clk_i);
    end
    if (apb_pready_o !== 1'b1) begin
      $display("gate_xreset: APB read not ready, pready %b", apb_pready_o);
      failed++;
    end
    #0.3 apb_psel_i = 1'b0;
    apb_penable_i = 1'b0;
    $display("gate_xreset: APB read done at cycle %0d", cycle);

    repeat (CheckCycles - ApbReadAt) @(posedge clk_i);

    // Each host must get request credits once the pool map has loaded
    for (int h = 0; h < NumHosts; h++) begin
      if (!credit_seen[h]) begin
        $display("gate_xreset: host %0d got no request credit in %0d cycles", h, cycle);
        failed++;
      end else begin
        passed++;
      end
    end
    $display("gate_xreset: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "gate_xreset: FAILED");
    end
    $finish;
  end

endmodule
