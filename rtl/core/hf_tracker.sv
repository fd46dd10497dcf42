// Transaction tracker

module hf_tracker
  import hf_pkg::*;
#(
    parameter hf_cfg_t Cfg = HF_CFG_DEFAULT
) (
    input logic clk_i,
    input logic rst_ni,

    // Allocation offers, one bank per host each cycle
    output logic [Cfg.NumHosts-1:0]                 offer_valid_o,
    output logic [Cfg.NumHosts-1:0][HF_ENTRY_W-1:0] offer_entry_o,
    input  logic [Cfg.NumHosts-1:0]                 take_i,
    input  logic [Cfg.NumHosts-1:0][ HF_DATA_W-1:0] take_data_i,
    input  logic [Cfg.NumHosts-1:0][ HF_MASK_W-1:0] take_mask_i,

    // Write buffer reads, source 0 scheduler and source 1 merge
    input  logic [Cfg.NumSubch-1:0][          1:0]                 rd_req_i,
    input  logic [Cfg.NumSubch-1:0][          1:0][HF_ENTRY_W-1:0] rd_entry_i,
    output logic [Cfg.NumSubch-1:0][          1:0]                 rd_gnt_o,
    output logic [Cfg.NumSubch-1:0]                                rd_valid_o,
    output logic [Cfg.NumSubch-1:0]                                rd_src_o,
    output logic [Cfg.NumSubch-1:0][HF_DATA_W-1:0]                 rd_data_o,
    output logic [Cfg.NumSubch-1:0][HF_MASK_W-1:0]                 rd_mask_o,

    // Memory access complete, which frees the entry and marks the release snapshot
    input logic [Cfg.NumSubch-1:0][1:0]                 done_valid_i,
    input logic [Cfg.NumSubch-1:0][1:0][HF_ENTRY_W-1:0] done_entry_i,
    input logic [Cfg.NumSubch-1:0][1:0][ HF_HOST_W-1:0] done_host_i,

    // Descriptors removed unissued from the queue of a retiring host
    input logic [Cfg.NumSubch-1:0]                 drop_valid_i,
    input logic [Cfg.NumSubch-1:0][HF_ENTRY_W-1:0] drop_entry_i,
    input logic [Cfg.NumSubch-1:0][ HF_HOST_W-1:0] drop_host_i,

    // Release snapshot
    input  logic                    snap_start_i,
    input  logic [Cfg.NumHosts-1:0] snap_hosts_i,
    output logic                    snap_empty_o,
    output logic [Cfg.NumHosts-1:0] snap_holders_o
);

  localparam int unsigned NumHosts = Cfg.NumHosts;
  localparam int unsigned NumSubch = Cfg.NumSubch;
  localparam int unsigned Entries = Cfg.TrkEntries;
  localparam int unsigned Banks = Cfg.TrkBanks;
  localparam int unsigned BankDepth = Cfg.TrkEntries / Cfg.TrkBanks;
  localparam int unsigned BankW = $clog2(Banks);
  localparam int unsigned IndexW = $clog2(BankDepth);
  localparam int unsigned HostW = (NumHosts > 1) ? $clog2(NumHosts) : 1;
  localparam int unsigned CountW = $clog2(Cfg.TrkHostMax + 1);
  localparam int unsigned ProjW = CountW + 1;
  localparam int unsigned PoolW = $clog2(Entries + 1);
  localparam int unsigned SumW = HostW + 1;
  localparam int unsigned Releases = 3 * NumSubch;
  localparam int unsigned ReleaseW = $clog2(Releases + 1);
  localparam int unsigned LevelW = ((CountW > ReleaseW) ? CountW : ReleaseW) + 1;

  // The shared count lags the takes by one cycle to keep take_i out of its
  // adder, and offers are decided one cycle ahead. Up to NumHosts entries
  // can be taken in each of the lagging, current and offered cycles, so the
  // shared pool is open only while 3*NumHosts entries are left in it. The
  // reservations of the other hosts then always stay intact. Frees reach the
  // count two cycles late, which only keeps it high.
  localparam int unsigned Reserved = Cfg.TrkReserved;
  localparam int unsigned HostMax = Cfg.TrkHostMax;
  localparam int unsigned SharedTotal = Entries - NumHosts * Reserved;
  localparam int unsigned SharedMargin = 3 * NumHosts;
  localparam bit SharedUsable = SharedTotal >= SharedMargin;
  localparam int unsigned SharedLimit = SharedUsable ? SharedTotal - SharedMargin : 0;

  // Rotation and offers
  logic [BankW-1:0] rot_q;
  logic [BankW-1:0] rot_next;
  logic [NumHosts-1:0] offer_valid_d;
  logic [NumHosts-1:0] offer_valid_q;
  logic [NumHosts-1:0][BankW-1:0] offer_bank_d;
  logic [NumHosts-1:0][BankW-1:0] offer_bank_q;
  logic [NumHosts-1:0][IndexW-1:0] offer_index_d;
  logic [NumHosts-1:0][IndexW-1:0] offer_index_q;

  // Pool state per bank
  logic [Banks-1:0][BankDepth-1:0] free_d;
  logic [Banks-1:0][BankDepth-1:0] free_q;
  logic [Banks-1:0][BankDepth-1:0] offered_d;
  logic [Banks-1:0][BankDepth-1:0] offered_q;
  logic [Banks-1:0][BankDepth-1:0] taken;
  logic [Banks-1:0][BankDepth-1:0] freed;
  logic [Banks-1:0][BankDepth-1:0] candidate;
  logic [Banks-1:0] pick_valid;
  logic [Banks-1:0][IndexW-1:0] pick_index;
  logic [Banks-1:0][BankDepth-1:0] pick_onehot;

  // Bank to host mapping of this cycle and the next
  logic [Banks-1:0][NumHosts-1:0] bank_host;
  logic [Banks-1:0][HostW-1:0] bank_host_idx;
  logic [Banks-1:0] bank_take;
  logic [Banks-1:0] bank_next_elig;

  // Owner host of every entry, one plane per bit of the host number
  logic [HostW-1:0][Entries-1:0] owner_d;
  logic [HostW-1:0][Entries-1:0] owner_q;
  logic [HostW-1:0][Banks-1:0][BankDepth-1:0] owner_set;

  // Releases from the subchannels, two done marks and one drop each
  logic [Releases-1:0] release_valid;
  logic [Releases-1:0][HF_ENTRY_W-1:0] release_entry;
  logic [Releases-1:0][HF_HOST_W-1:0] release_host;
  logic [Releases-1:0] release_valid_q;
  logic [Releases-1:0][HF_ENTRY_W-1:0] release_entry_q;
  logic [Releases-1:0][HF_HOST_W-1:0] release_host_q;
  logic [NumHosts-1:0][ReleaseW-1:0] host_frees;

  // Accounting
  logic [NumHosts-1:0][CountW-1:0] used_d;
  logic [NumHosts-1:0][CountW-1:0] used_q;
  logic [NumHosts-1:0][CountW-1:0] above;
  logic [NumHosts-1:0][ProjW-1:0] projected;
  logic [NumHosts-1:0] eligible;
  logic [NumHosts-1:0] level_above;
  logic [NumHosts-1:0] shared_up_d;
  logic [NumHosts-1:0] shared_up_q;
  logic [NumHosts-1:0][CountW-1:0] shared_down_d;
  logic [NumHosts-1:0][CountW-1:0] shared_down_q;
  logic [SumW-1:0] shared_up_count;
  logic [PoolW-1:0] shared_down_count;
  logic [PoolW-1:0] shared_d;
  logic [PoolW-1:0] shared_q;
  logic shared_open;

  // Write buffer ports per bank
  logic [Banks-1:0] wr_valid;
  logic [Banks-1:0][IndexW-1:0] wr_index;
  logic [Banks-1:0][HF_DATA_W-1:0] wr_data;
  logic [Banks-1:0][HF_MASK_W-1:0] wr_mask;

  assign rot_next = rot_q + BankW'(1);

  // Map each bank to the host it is offered to
  always_comb begin
    bank_host     = '0;
    bank_host_idx = '0;
    for (int unsigned h = 0; h < NumHosts; h++) begin
      for (int unsigned b = 0; b < Banks; b++) begin
        if (offer_valid_q[h] && offer_bank_q[h] == BankW'(b)) begin
          bank_host[b][h]  = 1'b1;
          bank_host_idx[b] = HostW'(h);
        end
      end
    end
  end

  // Decode takes
  always_comb begin
    bank_take = '0;
    taken     = '0;
    for (int unsigned b = 0; b < Banks; b++) begin
      bank_take[b] = |(bank_host[b] & take_i);
      if (bank_take[b]) taken[b] = offered_q[b];
    end
  end

  // Gather the done marks and drops of every subchannel
  always_comb begin
    for (int unsigned s = 0; s < NumSubch; s++) begin
      for (int unsigned k = 0; k < 2; k++) begin
        release_valid[3*s+k] = done_valid_i[s][k];
        release_entry[3*s+k] = done_entry_i[s][k];
        release_host[3*s+k]  = done_host_i[s][k];
      end
      release_valid[3*s+2] = drop_valid_i[s];
      release_entry[3*s+2] = drop_entry_i[s];
      release_host[3*s+2]  = drop_host_i[s];
    end
  end

  // Register the releases before they free anything. An entry is free one
  // cycle after its done mark or drop, which keeps the wires from the
  // subchannels off the paths of the pool and its counts.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_valid_q <= '0;
    end else begin
      release_valid_q <= release_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    release_entry_q <= release_entry;
    release_host_q  <= release_host;
  end

  // Decode frees
  always_comb begin
    freed = '0;
    for (int unsigned k = 0; k < Releases; k++) begin
      if (release_valid_q[k]) begin
        freed[release_entry_q[k][IndexW+:BankW]][release_entry_q[k][IndexW-1:0]] = 1'b1;
      end
    end
  end

  // Count the frees of each host
  always_comb begin
    for (int unsigned h = 0; h < NumHosts; h++) begin
      host_frees[h] = '0;
      for (int unsigned k = 0; k < Releases; k++) begin
        host_frees[h] = host_frees[h] +
                        ReleaseW'(release_valid_q[k] && release_host_q[k] == HF_HOST_W'(h));
      end
    end
  end

  assign free_d = (free_q & ~taken) | freed;

  // Record the owner of each taken entry
  always_comb begin
    for (int unsigned k = 0; k < HostW; k++) begin
      for (int unsigned b = 0; b < Banks; b++) begin
        owner_set[k][b] = bank_host_idx[b][k] ? taken[b] : '0;
      end
      owner_d[k] = (owner_q[k] & ~taken) | owner_set[k];
    end
  end

  // Pick the next offer of every bank, skipping the entry offered now
  assign candidate = free_q & ~offered_q;

  for (genvar b = 0; b < Banks; b++) begin : gen_bank
    hf_ffs #(
        .W(BankDepth)
    ) u_ffs (
        .in_i    (candidate[b]),
        .valid_o (pick_valid[b]),
        .idx_o   (pick_index[b]),
        .onehot_o(pick_onehot[b])
    );
  end

  // Project each host's count as if its current offer were taken
  always_comb begin
    for (int unsigned h = 0; h < NumHosts; h++) begin
      projected[h] = ProjW'(used_q[h]) + ProjW'(offer_valid_q[h]);
      eligible[h]  = (projected[h] < ProjW'(HostMax)) &&
                     ((projected[h] < ProjW'(Reserved)) || shared_open);
    end
  end

  assign shared_open = SharedUsable && (shared_q <= PoolW'(SharedLimit));

  // Form the offers of the next cycle
  always_comb begin
    bank_next_elig = '0;
    for (int unsigned h = 0; h < NumHosts; h++) begin
      offer_bank_d[h] = BankW'(h) + rot_next;
      offer_valid_d[h] = pick_valid[offer_bank_d[h]] && eligible[h];
      offer_index_d[h] = pick_index[offer_bank_d[h]];
      bank_next_elig[offer_bank_d[h]] = eligible[h];
    end
    for (int unsigned b = 0; b < Banks; b++) begin
      offered_d[b] = bank_next_elig[b] ? pick_onehot[b] : '0;
    end
  end

  // Count entries per host and the changes above reservation. The frees
  // leave the shared part first, down to the reservation, and a take adds to
  // it when the host stays at or above the reservation after its frees.
  // Both are formed from flops, so take_i only selects.
  always_comb begin
    for (int unsigned h = 0; h < NumHosts; h++) begin
      used_d[h] = used_q[h] + CountW'(take_i[h]) - CountW'(host_frees[h]);
      above[h] = (used_q[h] > CountW'(Reserved)) ? used_q[h] - CountW'(Reserved) : '0;
      shared_down_d[h] = (LevelW'(host_frees[h]) < LevelW'(above[h])) ?
                         CountW'(host_frees[h]) : above[h];
      level_above[h] = LevelW'(used_q[h]) >= LevelW'(host_frees[h]) + LevelW'(Reserved);
      shared_up_d[h] = take_i[h] && level_above[h];
    end
  end

  // Apply the registered changes to the shared count
  always_comb begin
    shared_up_count   = '0;
    shared_down_count = '0;
    for (int unsigned h = 0; h < NumHosts; h++) begin
      shared_up_count   = shared_up_count + SumW'(shared_up_q[h]);
      shared_down_count = shared_down_count + PoolW'(shared_down_q[h]);
    end
  end

  assign shared_d = shared_q + PoolW'(shared_up_count) - shared_down_count;

  // Steer take data to the bank of each taking host
  always_comb begin
    for (int unsigned b = 0; b < Banks; b++) begin
      wr_valid[b] = bank_take[b];
      wr_index[b] = offer_index_q[bank_host_idx[b]];
      wr_data[b]  = '0;
      wr_mask[b]  = '0;
      for (int unsigned h = 0; h < NumHosts; h++) begin
        if (bank_host[b][h]) begin
          wr_data[b] = wr_data[b] | take_data_i[h];
          wr_mask[b] = wr_mask[b] | take_mask_i[h];
        end
      end
    end
  end

  // Pool registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rot_q         <= '0;
      offer_valid_q <= '0;
      offer_bank_q  <= '0;
      offer_index_q <= '0;
      free_q        <= '1;
      offered_q     <= '0;
      owner_q       <= '0;
      used_q        <= '0;
      shared_up_q   <= '0;
      shared_down_q <= '0;
      shared_q      <= '0;
    end else begin
      rot_q         <= rot_next;
      offer_valid_q <= offer_valid_d;
      offer_bank_q  <= offer_bank_d;
      offer_index_q <= offer_index_d;
      free_q        <= free_d;
      offered_q     <= offered_d;
      owner_q       <= owner_d;
      used_q        <= used_d;
      shared_up_q   <= shared_up_d;
      shared_down_q <= shared_down_d;
      shared_q      <= shared_d;
    end
  end

  for (genvar h = 0; h < NumHosts; h++) begin : gen_offer
    assign offer_valid_o[h] = offer_valid_q[h];
    assign offer_entry_o[h] = HF_ENTRY_W'({offer_bank_q[h], offer_index_q[h]});
  end

  // Write buffer
  hf_trk_wbuf #(
      .Cfg(Cfg)
  ) u_wbuf (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .wr_valid_i(wr_valid),
      .wr_index_i(wr_index),
      .wr_data_i (wr_data),
      .wr_mask_i (wr_mask),
      .rd_req_i  (rd_req_i),
      .rd_entry_i(rd_entry_i),
      .rd_gnt_o  (rd_gnt_o),
      .rd_valid_o(rd_valid_o),
      .rd_src_o  (rd_src_o),
      .rd_data_o (rd_data_o),
      .rd_mask_o (rd_mask_o)
  );

  // Release snapshot
  hf_trk_snap #(
      .Cfg(Cfg)
  ) u_snap (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .entry_live_i  (~free_q | taken),
      .entry_new_i   (taken),
      .entry_free_i  (freed),
      .entry_owner_i (owner_d),
      .done_valid_i  (done_valid_i),
      .done_entry_i  (done_entry_i),
      .snap_start_i  (snap_start_i),
      .snap_hosts_i  (snap_hosts_i),
      .snap_empty_o  (snap_empty_o),
      .snap_holders_o(snap_holders_o)
  );

`ifndef SYNTHESIS
  initial begin
    assert (Banks >= 2 && (1 << BankW) == Banks)
    else $fatal(1, "hf_tracker needs a power-of-two bank count");
    assert (BankDepth * Banks == Entries && (1 << IndexW) == BankDepth)
    else $fatal(1, "hf_tracker needs power-of-two banks of equal size");
    assert (BankW + IndexW <= HF_ENTRY_W)
    else $fatal(1, "hf_tracker entry number does not fit HF_ENTRY_W");
    assert (NumHosts <= Banks)
    else $fatal(1, "hf_tracker needs a bank per host");
    assert (NumHosts * Reserved <= Entries && Reserved <= HostMax)
    else $fatal(1, "hf_tracker reservations exceed the pool");
  end

  // Reference sums for the pool invariants
  int unsigned used_total;
  int unsigned held_total;
  int unsigned charged_total;
  int unsigned above_total;
  always_comb begin
    used_total    = 0;
    charged_total = 0;
    above_total   = 0;
    for (int unsigned h = 0; h < NumHosts; h++) begin
      used_total += int'(used_q[h]);
      charged_total += (int'(used_q[h]) > Reserved) ? int'(used_q[h]) : Reserved;
      above_total += (int'(used_q[h]) > Reserved) ? int'(used_q[h]) - Reserved : 0;
    end
    held_total = Entries - $countones(free_q);
  end

  a_reservations :
  assert property (@(posedge clk_i) disable iff (!rst_ni) charged_total <= Entries);
  a_shared_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      int'(shared_q) + int'(shared_up_count) - int'(shared_down_count) == above_total);
  a_held_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_total == used_total);
  a_offer_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
      offered_q
  ) == $countones(
      offer_valid_q
  ));

  for (genvar h = 0; h < NumHosts; h++) begin : gen_host_sva
    a_take_offered :
    assert property (@(posedge clk_i) disable iff (!rst_ni) take_i[h] |-> offer_valid_q[h]);
    a_offer_bank :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     offer_valid_q[h] |-> offer_bank_q[h] == BankW'(h) + rot_q);
    a_offer_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     offer_valid_q[h] |-> free_q[offer_bank_q[h]][offer_index_q[h]]);
    a_offer_marked :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     offer_valid_q[h] |-> offered_q[offer_bank_q[h]][offer_index_q[h]]);
    for (genvar g = h + 1; g < NumHosts; g++) begin : gen_pair
      a_no_double_offer :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       offer_valid_q[h] && offer_valid_q[g] |->
                       {offer_bank_q[h], offer_index_q[h]} != {offer_bank_q[g], offer_index_q[g]});
    end
    a_used_max :
    assert property (@(posedge clk_i) disable iff (!rst_ni) used_q[h] <= CountW'(HostMax));
    a_used_floor :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(host_frees[h]) <= 32'(used_q[h]));
  end

  a_shared_floor :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(shared_down_count) <= 32'(shared_q) + 32'(shared_up_count));

  // Every release names a busy entry of its own host, and no entry twice
  for (genvar k = 0; k < Releases; k++) begin : gen_release_sva
    logic [HostW-1:0] release_owner;
    for (genvar j = 0; j < HostW; j++) begin : gen_owner_bit
      assign release_owner[j] = owner_q[j][release_entry_q[k][BankW+IndexW-1:0]];
    end

    a_release_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        release_valid_q[k] |-> {1'b0, release_entry_q[k]} < (HF_ENTRY_W + 1)'(Entries) &&
        32'(release_host_q[k]) < NumHosts);
    a_release_busy :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        release_valid_q[k] |->
        !free_q[release_entry_q[k][IndexW+:BankW]][release_entry_q[k][IndexW-1:0]]);
    a_release_owner :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        release_valid_q[k] |-> 32'(release_owner) == 32'(release_host_q[k]));
  end

  a_release_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
      freed
  ) == $countones(
      release_valid_q
  ));

  for (genvar b = 0; b < Banks; b++) begin : gen_bank_sva
    a_one_offer :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(offered_q[b]));
    a_one_host :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(bank_host[b]));
  end
`endif

endmodule
