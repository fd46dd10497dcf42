// Read-modify-write merge unit test

module tb_hf_rmw;
  import hf_pkg::*;
  import retpath_tb_pkg::*;

  localparam hf_cfg_t Cfg = HF_CFG_DEFAULT;
  localparam int RunCycles = 8000;
  localparam int ResetAt = 3000;
  localparam int FastFrom = 5000;
  localparam int FastTo = 6000;
  localparam int MaxErrors = 20;

  typedef struct {
    logic [HF_DATA_W-1:0] data;
    logic [HF_MASK_W-1:0] mask;
  } wb_line_t;

  logic clk;
  logic rst_ni;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  logic in_valid;
  hf_rmw_item_t in_item;
  logic in_failed_only;
  logic in_ready;
  logic wb_rd_req;
  logic [HF_ENTRY_W-1:0] wb_rd_entry;
  logic wb_rd_gnt;
  logic wb_rd_valid;
  logic [HF_DATA_W-1:0] wb_rd_data;
  logic [HF_MASK_W-1:0] wb_rd_mask;
  logic wbk_valid;
  hf_wbk_t wbk;
  logic wbk_ready;
  logic skip_valid;
  hf_bg_done_t skip;
  logic skip_ready;

  hf_rmw #(
      .Cfg(Cfg)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_ni),
      .in_valid_i      (in_valid),
      .in_i            (in_item),
      .in_failed_only_i(in_failed_only),
      .in_ready_o      (in_ready),
      .wb_rd_req_o     (wb_rd_req),
      .wb_rd_entry_o   (wb_rd_entry),
      .wb_rd_gnt_i     (wb_rd_gnt),
      .wb_rd_valid_i   (wb_rd_valid),
      .wb_rd_data_i    (wb_rd_data),
      .wb_rd_mask_i    (wb_rd_mask),
      .wbk_valid_o     (wbk_valid),
      .wbk_o           (wbk),
      .wbk_ready_i     (wbk_ready),
      .skip_valid_o    (skip_valid),
      .skip_o          (skip),
      .skip_ready_i    (skip_ready)
  );

  rng_t rng;
  wb_line_t wb_mem[logic [HF_ENTRY_W-1:0]];
  hf_wbk_t exp_wbk[$];
  hf_bg_done_t exp_skip[$];
  logic [HF_ENTRY_W-1:0] exp_entry[$];
  int return_due[$];
  logic [HF_ENTRY_W-1:0] return_entry[$];
  int cycle;
  int passed;
  int failed;
  int merged;
  int poisoned;
  int skipped;
  int gnt_percent;
  int ready_percent;
  int in_percent;
  int fast_count;
  bit in_taken;

  function automatic void fail(string msg);
    failed++;
    if (failed <= MaxErrors) $display("[%0d] ERROR %s", cycle, msg);
  endfunction

  function automatic void check(bit ok, string msg);
    if (ok) passed++;
    else fail(msg);
  endfunction

  // Write buffer contents, fixed once drawn
  function automatic wb_line_t wb_line(logic [HF_ENTRY_W-1:0] entry);
    wb_line_t line;
    int unsigned pick;
    if (!wb_mem.exists(entry)) begin
      line.data = rng_line(rng);
      pick = rng_below(rng, 10);
      if (pick == 0) line.mask = '0;
      else if (pick == 1) line.mask = '1;
      else line.mask = rng_next(rng);
      wb_mem[entry] = line;
    end
    return wb_mem[entry];
  endfunction

  // Write-back decision from the contract: a scrub rewrites a corrected line
  // unless only the failed group was corrected, and an unreadable line
  function automatic bit model_write(hf_rmw_item_t item, logic failed_only);
    if (item.meta.kind != HF_KIND_SCRUB) return 1'b1;
    if (item.state == HF_LINE_CORRECTED) return !failed_only;
    return item.state == HF_LINE_UNCORR;
  endfunction

  // Reference merge from the contract
  function automatic hf_wbk_t model_merge(hf_rmw_item_t item);
    hf_wbk_t  result;
    wb_line_t line;
    result.wctx = item.meta.wctx;
    result.poison = item.meta.poison || item.state == HF_LINE_POISON ||
                    item.state == HF_LINE_UNCORR;
    result.data = item.data;
    if (item.meta.kind == HF_KIND_RMW) begin
      line = wb_line(item.meta.entry);
      for (int i = 0; i < HF_MASK_W; i++) begin
        if (line.mask[i]) result.data[8*i+:8] = line.data[8*i+:8];
      end
    end
    return result;
  endfunction

  function automatic hf_rmw_item_t new_item();
    hf_rmw_item_t item;
    item = '0;
    item.meta.kind = rng_chance(rng, 70) ? HF_KIND_RMW :
        rng_chance(rng, 50) ? HF_KIND_SCRUB : HF_KIND_SPARE;
    item.meta.line = HF_SUB_LINE_W'(rng_next(rng));
    item.meta.host = HF_HOST_W'(rng_below(rng, Cfg.NumHosts));
    item.meta.entry = HF_ENTRY_W'(rng_below(rng, 64));
    item.meta.wctx = HF_WCTX_W'(rng_below(rng, Cfg.WrCtx));
    item.meta.poison = rng_chance(rng, 10);
    item.state = hf_line_st_e'(rng_below(rng, 4));
    item.data = rng_line(rng);
    return item;
  endfunction

  task automatic clear_model();
    exp_wbk.delete();
    exp_skip.delete();
    exp_entry.delete();
    return_due.delete();
    return_entry.delete();
  endtask

  task automatic step();
    wb_line_t line;
    @(negedge clk);

    // Offer an item and hold it until taken
    if (in_taken) in_valid = 1'b0;
    in_taken = 1'b0;
    if (!in_valid && rng_chance(rng, in_percent)) begin
      in_valid       = 1'b1;
      in_item        = new_item();
      in_failed_only = rng_chance(rng, 30);
    end

    // Grant write buffer reads and return data two cycles later
    wb_rd_gnt   = wb_rd_req && rng_chance(rng, gnt_percent);
    wb_rd_valid = 1'b0;
    wb_rd_data  = rng_line(rng);
    wb_rd_mask  = rng_next(rng);
    if (return_due.size() > 0 && return_due[0] == cycle) begin
      void'(return_due.pop_front());
      line        = wb_line(return_entry.pop_front());
      wb_rd_valid = 1'b1;
      wb_rd_data  = line.data;
      wb_rd_mask  = line.mask;
    end
    wbk_ready  = rng_chance(rng, ready_percent);
    skip_ready = rng_chance(rng, ready_percent);
    #1;

    // Check what the unit did in this cycle
    if (wb_rd_gnt) begin
      if (exp_entry.size() == 0) begin
        fail("write buffer read for an item that needs none");
      end else begin
        check(wb_rd_entry == exp_entry.pop_front(), "write buffer entries in item order");
      end
      return_due.push_back(cycle + 2);
      return_entry.push_back(wb_rd_entry);
    end
    if (in_valid && in_ready) begin
      if (model_write(in_item, in_failed_only)) begin
        exp_wbk.push_back(model_merge(in_item));
      end else begin
        exp_skip.push_back('{kind: in_item.meta.kind, line: in_item.meta.line,
                           wctx: in_item.meta.wctx, written: 1'b0, err: 1'b0});
      end
      if (in_item.meta.kind == HF_KIND_RMW) exp_entry.push_back(in_item.meta.entry);
      in_taken = 1'b1;
    end
    if (wbk_valid && wbk_ready) begin
      if (exp_wbk.size() == 0) begin
        fail("unexpected write-back");
      end else begin
        hf_wbk_t expected;
        expected = exp_wbk.pop_front();
        check(wbk.wctx == expected.wctx, "write-back context");
        check(wbk.poison == expected.poison, "write-back poison");
        check(wbk.data == expected.data, "merged data");
        merged++;
        if (expected.poison) poisoned++;
        if (cycle >= FastFrom + 20 && cycle < FastTo) fast_count++;
      end
    end
    if (skip_valid && skip_ready) begin
      if (exp_skip.size() == 0) begin
        fail("unexpected skipped write-back");
      end else begin
        check(skip == exp_skip.pop_front(), "skipped write-back fields");
        skipped++;
        if (cycle >= FastFrom + 20 && cycle < FastTo) fast_count++;
      end
    end
    cycle++;
  endtask

  initial begin
    rng.state      = 64'h0badc0de_2468ace1;
    rst_ni         = 1'b0;
    in_valid       = 1'b0;
    in_taken       = 1'b0;
    in_item        = '0;
    in_failed_only = 1'b0;
    skip_ready     = 1'b0;
    skipped        = 0;
    wb_rd_gnt      = 1'b0;
    wb_rd_valid    = 1'b0;
    wb_rd_data     = '0;
    wb_rd_mask     = '0;
    wbk_ready      = 1'b0;
    cycle          = 0;
    passed         = 0;
    failed         = 0;
    merged         = 0;
    poisoned       = 0;
    fast_count     = 0;
    gnt_percent    = 60;
    ready_percent  = 60;
    in_percent     = 70;
    repeat (3) @(negedge clk);
    rst_ni = 1'b1;
    $display("tb_hf_rmw: random items with grant and write-back backpressure");

    for (int i = 0; i < RunCycles; i++) begin
      if (i == ResetAt) begin
        // Reset in mid-traffic, an item is offered right after
        $display("tb_hf_rmw: reset with %0d write-backs pending", exp_wbk.size());
        @(negedge clk);
        rst_ni    = 1'b0;
        in_valid  = 1'b0;
        in_taken  = 1'b0;
        wb_rd_gnt = 1'b0;
        wb_rd_valid = 1'b0;
        repeat (2) @(negedge clk);
        clear_model();
        rst_ni = 1'b1;
      end
      if (i == FastFrom) begin
        $display("tb_hf_rmw: full rate phase");
        gnt_percent   = 100;
        ready_percent = 100;
        in_percent    = 100;
      end
      if (i == FastTo) begin
        gnt_percent   = 50;
        ready_percent = 30;
        in_percent    = 80;
      end
      step();
      if (i % 2000 == 0) $display("tb_hf_rmw: cycle %0d, %0d merged", cycle, merged);
    end

    // Drain
    in_percent    = 0;
    gnt_percent   = 100;
    ready_percent = 100;
    repeat (50) step();
    check(exp_wbk.size() == 0 && exp_skip.size() == 0 && !in_valid, "all items written back");
    $display("tb_hf_rmw: %0d write-backs in %0d full rate cycles", fast_count,
             FastTo - FastFrom - 20);
    check(fast_count >= (FastTo - FastFrom - 20) * 95 / 100, "one item per cycle sustained");
    check(poisoned > 100, "poison cases covered");
    check(skipped > 50, "skipped scrub write-backs covered");
    $display("tb_hf_rmw: %0d merged, %0d poisoned, %0d scrub lines not written back", merged,
             poisoned, skipped);
    $display("tb_hf_rmw: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_hf_rmw failed");
    $finish;
  end

  initial begin
    #2ms;
    $display("tb_hf_rmw: 0 passed, 1 failed (watchdog)");
    $fatal(1, "tb_hf_rmw timed out");
  end

endmodule
