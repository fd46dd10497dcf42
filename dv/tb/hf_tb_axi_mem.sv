// AXI memory model and protocol checker of one subchannel port

module hf_tb_axi_mem
  import hf_pkg::*;
  import hf_tb_pkg::*;
#(
    parameter int unsigned Subch = 0
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  int unsigned seed_i,
    input  logic        aw_valid_i,
    input  hf_axi_ax_t  aw_i,
    output logic        aw_ready_o,
    input  logic        w_valid_i,
    input  hf_axi_w_t   w_i,
    output logic        w_ready_o,
    output logic        b_valid_o,
    output hf_axi_b_t   b_o,
    input  logic        b_ready_i,
    input  logic        ar_valid_i,
    input  hf_axi_ax_t  ar_i,
    output logic        ar_ready_o,
    output logic        r_valid_o,
    output hf_axi_r_t   r_o,
    input  logic        r_ready_i
);

  localparam int NumIds = 1 << HF_AXI_ID_W;
  localparam int PickWindow = 16;

  typedef struct {
    logic [HF_AXI_ID_W-1:0] id;
    longint                 line;
    bit [HF_DATA_W-1:0]     data;
    bit [HF_CHECK_W-1:0]    user;
    logic [1:0]             resp;
    longint                 due;
  } read_t;

  typedef struct {
    logic [HF_AXI_ID_W-1:0] id;
    longint                 line;
    logic [1:0]             resp;
    longint                 due;
  } write_t;

  logic [63:0] rng = 64'h1;
  bit in_reset = 1'b0;
  read_t reads[$];
  write_t writes[$];
  write_t aw_q[$];
  hf_axi_w_t w_q[$];
  bit rd_busy[NumIds] = '{default: 1'b0};
  bit wr_busy[NumIds] = '{default: 1'b0};
  longint rd_line[NumIds];
  longint wr_line[NumIds];
  int readers[longint];
  bit writer[longint];
  bit ar_hold = 1'b0;
  bit aw_hold = 1'b0;
  bit w_hold = 1'b0;
  hf_axi_ax_t ar_prev;
  hf_axi_ax_t aw_prev;
  hf_axi_w_t w_prev;

  // Commands taken and not yet answered, for the end-of-test checks
  int open_cmds = 0;

  function automatic string port_name();
    return $sformatf("subch %0d", Subch);
  endfunction

  function automatic longint draw_due(int latency);
    longint extra = 0;
    if (latency_jitter[Subch] > 0) extra = longint'(rng_below(rng, latency_jitter[Subch] + 1));
    return cycle + longint'(latency) + extra;
  endfunction

  function automatic bit check_ax(string channel, hf_axi_ax_t ax, int id_limit);
    bit ok = 1'b1;
    if (ax.len != 8'd0 || ax.size != HF_AXI_SIZE_64B || ax.burst != HF_AXI_BURST_INCR) begin
      tb_error($sformatf(
               "%s %s id %0d: len %0d size %0d burst %0d",
               port_name(),
               channel,
               ax.id,
               ax.len,
               ax.size,
               ax.burst
               ));
      ok = 1'b0;
    end
    if (ax.addr[5:0] != '0) begin
      tb_error($sformatf(
               "%s %s id %0d: address 0x%0x not line aligned", port_name(), channel, ax.id, ax.addr
               ));
      ok = 1'b0;
    end
    if (int'(ax.id) >= id_limit) begin
      tb_error($sformatf("%s %s id %0d out of range", port_name(), channel, ax.id));
      ok = 1'b0;
    end
    return ok;
  endfunction

  function automatic void accept_ar(hf_axi_ax_t ar);
    read_t  entry;
    longint line = longint'(ar.addr[HF_AXI_ADDR_W-1:6]);
    ar_count[Subch]++;
    if (int'(ar.id) < int'(Cfg.RdCtx - Cfg.RdCtxRsv)) begin
      host_rd_open[Subch]++;
      host_ar_total[Subch]++;
      note_host_cmd(int'(Subch), line, 1'b0);
      if (host_rd_open[Subch] > host_rd_peak[Subch]) host_rd_peak[Subch] = host_rd_open[Subch];
      host_ar_cycle[Subch] = cycle;
      host_ar_line[Subch] = line;
      host_ar_id[Subch] = int'(ar.id);
    end
    if (check_ax("AR", ar, Cfg.RdCtx)) tb_pass();
    if (rd_busy[ar.id])
      tb_error($sformatf("%s AR id %0d reused while outstanding", port_name(), ar.id));
    if (writer.exists(line) && writer[line]) begin
      tb_error($sformatf("%s AR line 0x%08x while a write to it is outstanding", port_name(), line
               ));
    end
    rd_busy[ar.id] = 1'b1;
    rd_line[ar.id] = line;
    open_cmds++;
    readers[line] = readers.exists(line) ? readers[line] + 1 : 1;
    entry.id = ar.id;
    entry.line = line;
    entry.resp = 2'(hf_mem_read(int'(Subch), line, int'(ar.id), entry.data, entry.user));
    entry.due = draw_due(rd_latency[Subch]);
    reads.push_back(entry);
  endfunction

  function automatic void accept_aw(hf_axi_ax_t aw);
    write_t entry;
    longint line = longint'(aw.addr[HF_AXI_ADDR_W-1:6]);
    aw_count[Subch]++;
    if (int'(aw.id) < int'(Cfg.WrCtx - Cfg.WrCtxRsv)) begin
      host_wr_open[Subch]++;
      host_aw_total[Subch]++;
      note_host_cmd(int'(Subch), line, 1'b1);
      if (host_wr_open[Subch] > host_wr_peak[Subch]) host_wr_peak[Subch] = host_wr_open[Subch];
    end
    if (check_ax("AW", aw, Cfg.WrCtx)) tb_pass();
    if (wr_busy[aw.id])
      tb_error($sformatf("%s AW id %0d reused while outstanding", port_name(), aw.id));
    if ((writer.exists(line) && writer[line]) || (readers.exists(line) && readers[line] > 0)) begin
      tb_error($sformatf(
               "%s AW line 0x%08x while another command to it is outstanding", port_name(), line));
    end
    if (forbid_write.exists((longint'(Subch) << 32) | line)) begin
      forbid_hits++;
      tb_error($sformatf("%s AW id %0d to line 0x%08x of a discarded write beat", port_name(),
                         aw.id, line));
    end
    wr_busy[aw.id] = 1'b1;
    wr_line[aw.id] = line;
    open_cmds++;
    writer[line] = 1'b1;
    entry.id = aw.id;
    entry.line = line;
    entry.resp = HF_AXI_OKAY;
    entry.due = 0;
    aw_q.push_back(entry);
  endfunction

  function automatic void accept_w(hf_axi_w_t w);
    if (w.strb != '1 || !w.last) begin
      tb_error($sformatf("%s W strb %0x last %0d", port_name(), w.strb, w.last));
    end else begin
      tb_pass();
    end
    w_q.push_back(w);
  endfunction

  // Store each write once both its AW and W have arrived
  function automatic void pair_writes();
    write_t entry;
    hf_axi_w_t w;
    while (aw_q.size() > 0 && w_q.size() > 0) begin
      entry = aw_q.pop_front();
      w = w_q.pop_front();
      entry.resp = 2'(hf_mem_write(int'(Subch), entry.line, int'(entry.id), w.data, w.user));
      entry.due = draw_due(wr_latency[Subch]);
      writes.push_back(entry);
    end
  endfunction

  function automatic void retire_read(logic [HF_AXI_ID_W-1:0] id);
    longint line = rd_line[id];
    rd_busy[id] = 1'b0;
    open_cmds--;
    if (int'(id) < int'(Cfg.RdCtx - Cfg.RdCtxRsv)) host_rd_open[Subch]--;
    if (int'(id) == host_ar_id[Subch] && line == host_ar_line[Subch]) host_r_cycle[Subch] = cycle;
    if (readers.exists(line)) begin
      readers[line] = readers[line] - 1;
      if (readers[line] <= 0) readers.delete(line);
    end
  endfunction

  function automatic void retire_write(logic [HF_AXI_ID_W-1:0] id);
    longint line = wr_line[id];
    wr_busy[id] = 1'b0;
    open_cmds--;
    if (int'(id) < int'(Cfg.WrCtx - Cfg.WrCtxRsv)) host_wr_open[Subch]--;
    if (writer.exists(line)) writer.delete(line);
  endfunction

  // Pick a due entry, oldest first or at random among the first few
  function automatic int pick_read();
    int due_idx[$];
    for (int i = 0; i < reads.size() && i < PickWindow; i++) begin
      if (reads[i].due <= cycle) due_idx.push_back(i);
      if (!reorder[Subch] && due_idx.size() > 0) break;
    end
    if (due_idx.size() == 0) return -1;
    return due_idx[rng_below(rng, due_idx.size())];
  endfunction

  function automatic int pick_write();
    int due_idx[$];
    for (int i = 0; i < writes.size() && i < PickWindow; i++) begin
      if (int'(writes[i].id) >= int'(Cfg.WrCtx - Cfg.WrCtxRsv) &&
          bg_b_hold.exists((longint'(Subch) << 32) | (writes[i].line & 64'hffff_ffff))) begin
        continue;
      end
      if (writes[i].due <= cycle) due_idx.push_back(i);
      if (!reorder[Subch] && due_idx.size() > 0) break;
    end
    if (due_idx.size() == 0) return -1;
    return due_idx[rng_below(rng, due_idx.size())];
  endfunction

  // Check that a stalled channel holds valid and payload
  function automatic void check_hold();
    if (ar_hold && (!ar_valid_i || ar_i != ar_prev)) begin
      tb_error($sformatf("%s AR changed before ready", port_name()));
    end
    if (aw_hold && (!aw_valid_i || aw_i != aw_prev)) begin
      tb_error($sformatf("%s AW changed before ready", port_name()));
    end
    if (w_hold && (!w_valid_i || w_i != w_prev)) begin
      tb_error($sformatf("%s W changed before ready", port_name()));
    end
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    int idx;
    if (!rst_ni) begin
      // Check the port stays quiet, from the first clock edge in reset on
      if (in_reset && (ar_valid_i || aw_valid_i || w_valid_i)) begin
        tb_error($sformatf("%s: valid in reset", port_name()));
      end

      // Drop transfers in flight; stored lines persist
      if (!in_reset) begin
        in_reset = 1'b1;
        hf_model_port_reset(int'(Subch));
        rng = rng_seed(seed_i + 32'(reset_count) * 7919, 100 + Subch);
        reads.delete();
        writes.delete();
        aw_q.delete();
        w_q.delete();
        readers.delete();
        writer.delete();
        rd_busy   = '{default: 1'b0};
        wr_busy   = '{default: 1'b0};
        open_cmds = 0;
        host_rd_open[Subch] = 0;
        host_wr_open[Subch] = 0;
      end
      ar_hold = 1'b0;
      aw_hold = 1'b0;
      w_hold  = 1'b0;
      aw_ready_o <= 1'b0;
      w_ready_o <= 1'b0;
      ar_ready_o <= 1'b0;
      b_valid_o <= 1'b0;
      b_o <= '0;
      r_valid_o <= 1'b0;
      r_o <= '0;
    end else begin
      in_reset = 1'b0;
      check_hold();

      // Take commands before retiring responses, so a command that meets a response
      // in the same cycle still counts as overlapping it
      if (ar_valid_i && ar_ready_o) begin
        note_progress();
        accept_ar(ar_i);
      end
      if (aw_valid_i && aw_ready_o) begin
        note_progress();
        accept_aw(aw_i);
      end
      if (w_valid_i && w_ready_o) accept_w(w_i);
      pair_writes();
      if (r_valid_o && r_ready_i) retire_read(r_o.id);
      if (b_valid_o && b_ready_i) retire_write(b_o.id);

      ar_hold = ar_valid_i && !ar_ready_o;
      aw_hold = aw_valid_i && !aw_ready_o;
      w_hold  = w_valid_i && !w_ready_o;
      ar_prev = ar_i;
      aw_prev = aw_i;
      w_prev  = w_i;

      // Drive the next read beat
      if (!r_valid_o || r_ready_i) begin
        idx = pick_read();
        if (idx >= 0) begin
          r_valid_o <= 1'b1;
          r_o.id <= reads[idx].id;
          r_o.data <= reads[idx].data;
          r_o.user <= reads[idx].user;
          r_o.resp <= reads[idx].resp;
          r_o.last <= 1'b1;
          reads.delete(idx);
        end else begin
          r_valid_o <= 1'b0;
        end
      end

      // Drive the next write response
      if (!b_valid_o || b_ready_i) begin
        idx = pick_write();
        if (idx >= 0) begin
          b_valid_o <= 1'b1;
          b_o.id <= writes[idx].id;
          b_o.resp <= writes[idx].resp;
          writes.delete(idx);
        end else begin
          b_valid_o <= 1'b0;
        end
      end

      ar_ready_o <= rng_below(rng, 100) < ar_ready_pct[Subch];
      aw_ready_o <= rng_below(rng, 100) < aw_ready_pct[Subch];
      w_ready_o  <= rng_below(rng, 100) < w_ready_pct[Subch];
    end
  end

endmodule
