// Tests for cover points that the other tests miss

  localparam longint RmwBlockCycles = 400;

  // Partial writes of two hosts on one subchannel while its AW channel is stopped. The merge
  // reads still complete, so the write-backs back up through the scheduler into the merge
  // unit's output queue. Afterwards every line is read back against the model.
  task automatic test_rmw_backup();
    int Subch = 4;
    logic [HF_HOST_LINE_W-1:0] lines[2][$];
    longint completions;

    // Give the lines known contents, then stop AW
    run_cycles(PartitionLoadCycles);
    for (int h = 0; h < 2; h++) begin
      for (int i = 0; i < 12; i++) begin
        lines[h].push_back(any_line(Subch));
        push(h, HF_OP_WR, lines[h][i]);
      end
    end
    wait_idle();
    aw_ready_pct[Subch] = 0;

    // Merges and reads of the same subchannel pile up behind the stopped channel
    completions = rsp_count[0] + rsp_count[1];
    for (int h = 0; h < 2; h++) begin
      foreach (lines[h][i]) push(h, HF_OP_WR_PTL, lines[h][i], rng_next(rng) | 64'h1);
      for (int i = 0; i < 8; i++) push(h + 2, HF_OP_RD, any_line(Subch));
    end
    run_cycles(RmwBlockCycles);
    $display("[%0d] rmw_backup: %0d requests outstanding after %0d cycles without AW", cycle,
             outstanding[0] + outstanding[1], RmwBlockCycles);
    if (outstanding[0] + outstanding[1] != 24 || rsp_count[0] + rsp_count[1] != completions) begin
      tb_error($sformatf("rmw_backup: %0d partial writes completed while AW was stopped",
                         rsp_count[0] + rsp_count[1] - completions));
    end else begin
      tb_pass();
    end

    // Release AW, then read every line back merged
    aw_ready_pct[Subch] = 100;
    wait_idle();
    for (int h = 0; h < 2; h++) begin
      foreach (lines[h][i]) begin
        push(h, HF_OP_RD, lines[h][i]);
        push(h, HF_OP_WR_PTL, lines[h][i], rng_next(rng) | 64'h1);
        push(h, HF_OP_RD, lines[h][i]);
      end
    end
    wait_idle();
  endtask

  // A patrol that runs into the sparing window, then a further error on the spared lines.
  // Sparing of one rank starts with a write-back that fails once, so the lines above it stay
  // locked until its retry passes. The patrol, started at line 0 behind the watermark, catches
  // up with those lines, and a scrub of one must end unwritten. Once the rank is spared, a
  // second device of the rank flips a symbol, so reads of the spared lines are corrected in
  // the spared layout.
  task automatic test_spare_patrol();
    int Subch = 6;
    int Rank = 0;
    int Host = 0;
    int Failing = 2;
    int Second = 7;
    int Limit = 383;
    longint ErrLine = 37;
    longint took;
    logic [HF_APB_DATA_W-1:0] lines_before;
    logic [HF_APB_DATA_W-1:0] lines_after;

    if (!needs_units(1'b1, 1'b1)) return;
    scrub_setup(20, Limit);
    for (int i = 0; i <= Limit; i++) push(Host, HF_OP_WR, host_addr(Subch, longint'(i)));
    wait_host_idle(Host);
    wr_latency[Subch] = 10;
    latency_jitter[Subch] = 80;
    reorder[Subch] = 1'b1;
    hf_model_set_write_err_once(Subch, ErrLine);
    collect_events(EvqStored + 1);
    ev_got1.delete();
    ev_got0.delete();
    mon_start();
    mark_device(Host, Subch, Rank, Failing, 8);

    // Clear the fault so the patrol reads write nothing back, then start the patrol
    hf_model_clear_faults();
    set_patrol(1'b1, 2);
    for (int i = 0; i < 32; i++) begin
      push(Host, HF_OP_RD, host_addr(Subch, longint'(rng_below(rng, Limit + 1))));
    end
    spare_poll(Subch, Rank, SpareBound, 1'b1, took);
    set_patrol(1'b0, 2);
    wait_idle();
    run_cycles(ScrubSettle);
    if (hf_model_write_err_fired(Subch, ErrLine) != 1) begin
      tb_error("spare_patrol: the sparing write-back of the errored line never failed");
    end else begin
      tb_pass();
    end
    spare_settle(Subch, Rank, 1);
    collect_events(EvqStored + 1);
    ev_got1.delete();
    ev_got0.delete();

    // One flipped symbol on a second device of the spared rank. The threshold is raised
    // first, because the second device must not be marked.
    err_setup(ThresholdOff);
    reg_read(corr_lines_reg(Subch), lines_before);
    hf_model_set_fault(Subch, Rank, Second, FaultXor, symbol_pattern(1));
    for (int i = 0; i < 24; i++) push(Host, HF_OP_RD, host_addr(Subch, longint'(16 * i)));
    for (int i = 0; i < 8; i++) begin
      push(Host, HF_OP_WR_PTL, host_addr(Subch, longint'(16 * i + 1)), rng_next(rng) | 64'h1);
      push(Host, HF_OP_RD, host_addr(Subch, longint'(16 * i + 1)));
    end
    wait_host_idle(Host);
    run_cycles(ScrubSettle);
    reg_read(corr_lines_reg(Subch), lines_after);
    $display("[%0d] spare_patrol: CORR_LINES[%0d] %0d before and %0d after the reads of spared lines",
             cycle, Subch, lines_before, lines_after);
    if (lines_after == lines_before) begin
      tb_error("spare_patrol: no read of a spared line was corrected");
    end else begin
      tb_pass();
    end

    // Read the lines again without the fault
    hf_model_clear_faults();
    for (int i = 0; i < 24; i++) push(Host, HF_OP_RD, host_addr(Subch, longint'(16 * i)));
    wait_host_idle(Host);
    run_cycles(ScrubSettle);
    check_scrub_follow(1'b1);
    collect_events(EvqStored + 1);
    ev_got1.delete();
    ev_got0.delete();
  endtask

  // Partial writes to spared lines while a second device of the rank flips a symbol. The
  // merge reads are corrected in the spared layout and start no demand scrub. The lines are
  // read back once the fault is gone.
  task automatic test_spare_merge();
    int Subch = 2;
    int Rank = 0;
    int Host = 0;
    int Failing = 5;
    int Second = 1;
    int Limit = 63;
    longint took;
    logic [HF_APB_DATA_W-1:0] lines_before;
    logic [HF_APB_DATA_W-1:0] lines_after;

    if (!needs_units(1'b1, 1'b1)) return;
    scrub_setup(20, Limit);
    for (int i = 0; i <= Limit; i++) push(Host, HF_OP_WR, host_addr(Subch, longint'(i)));
    wait_host_idle(Host);
    mon_start();
    mark_device(Host, Subch, Rank, Failing, 8);
    hf_model_clear_faults();
    spare_poll(Subch, Rank, SpareBound, 1'b1, took);
    wait_idle();
    run_cycles(ScrubSettle);
    spare_settle(Subch, Rank, 0);
    collect_events(EvqStored + 1);
    ev_got1.delete();
    ev_got0.delete();

    // Merge onto spared lines with one flipped symbol on the second device
    err_setup(ThresholdOff);
    reg_read(corr_lines_reg(Subch), lines_before);
    hf_model_set_fault(Subch, Rank, Second, FaultXor, symbol_pattern(1));
    for (int i = 0; i <= Limit; i += 4) begin
      push(Host, HF_OP_WR_PTL, host_addr(Subch, longint'(i)), rng_next(rng) | 64'h1);
    end
    wait_host_idle(Host);
    run_cycles(ScrubSettle);
    reg_read(corr_lines_reg(Subch), lines_after);
    $display("[%0d] spare_merge: CORR_LINES[%0d] %0d before and %0d after the merges onto spared lines",
             cycle, Subch, lines_before, lines_after);
    if (lines_after == lines_before) begin
      tb_error("spare_merge: no merge read of a spared line was corrected");
    end else begin
      tb_pass();
    end

    // Read the merged lines without the fault
    hf_model_clear_faults();
    for (int i = 0; i <= Limit; i += 4) push(Host, HF_OP_RD, host_addr(Subch, longint'(i)));
    wait_host_idle(Host);
    run_cycles(ScrubSettle);
    check_scrub_follow(1'b0);
    collect_events(EvqStored + 1);
    ev_got1.delete();
    ev_got0.delete();
  endtask
