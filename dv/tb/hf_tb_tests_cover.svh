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
