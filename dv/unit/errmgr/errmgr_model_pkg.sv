// Error manager reference model

package errmgr_model_pkg;
  import hf_pkg::*;

  localparam int MaxSubch = 8;
  localparam int Devices = MaxSubch * HF_RANKS * HF_DEVICES;
  localparam int Ranks = MaxSubch * HF_RANKS;
  localparam int Groups = 8;
  localparam int CountMax = 65535;
  localparam logic [HF_DEV_W-1:0] NoDevice = '1;

  typedef struct {
    logic [HF_SUBCH_W-1:0]    subch;
    logic [HF_SUB_LINE_W-1:0] line;
  } poison_entry_t;

  typedef struct {
    logic [HF_SUBCH_W-1:0] subch;
    logic [HF_RANK_W-1:0]  rank;
    logic [HF_DEV_W-1:0]   dev;
  } spare_t;

  function automatic int device_index(int subch, int rank, int dev);
    return 40 * subch + 10 * rank + dev;
  endfunction

  // Overflow record group of an event kind
  function automatic int kind_group(hf_event_e kind);
    case (kind)
      HF_EV_CORRECTED: return 0;
      HF_EV_UNCORR: return 1;
      HF_EV_RD_ERR: return 2;
      HF_EV_WR_ERR: return 3;
      HF_EV_FIREWALL: return 4;
      HF_EV_DEV_FAILED, HF_EV_DEV_REFUSED, HF_EV_POISON_FULL: return 5;
      HF_EV_SPARE_DONE, HF_EV_SPARE_ERR: return 6;
      default: return 7;
    endcase
  endfunction

  function automatic string event_text(hf_event_t ev);
    return $sformatf(
        "%s s%0d r%0d d%0d hosts %02h info %08h",
        ev.kind.name(),
        ev.subch,
        ev.rank,
        ev.dev,
        ev.hosts,
        ev.info
    );
  endfunction

  class errmgr_model;
    int corr[Devices];
    int uncorr[Devices];
    int bucket[Devices];
    bit failed[Ranks];
    int failed_dev[Ranks];
    poison_entry_t poison[$];
    bit poison_last_valid;
    poison_entry_t poison_last;
    int poison_depth;
    hf_event_t events[$];
    spare_t spares[$];
    int threshold;
    bit spare_en;

    function new(int depth);
      poison_depth = depth;
      reset();
    endfunction

    function void reset();
      foreach (corr[i]) begin
        corr[i]   = 0;
        uncorr[i] = 0;
        bucket[i] = 0;
      end
      foreach (failed[i]) begin
        failed[i]     = 0;
        failed_dev[i] = 0;
      end
      poison.delete();
      poison_last_valid = 0;
      events.delete();
      spares.delete();
      threshold = 64;
      spare_en  = 1;
    endfunction

    function automatic int add_sat(int value, int inc);
      return (value + inc > CountMax) ? CountMax : value + inc;
    endfunction

    // Device with the most corrected symbols, lowest on a tie, none if zero
    function automatic logic [HF_DEV_W-1:0] top_device(hf_corr_rec_t rec);
      int best;
      int best_count;
      best = 0;
      best_count = 0;
      for (int d = 0; d < HF_DEVICES; d++) begin
        if (int'(rec.dev_count[d]) > best_count) begin
          best = d;
          best_count = int'(rec.dev_count[d]);
        end
      end
      return (best_count == 0) ? NoDevice : HF_DEV_W'(best);
    endfunction

    function void add_poison(int subch, logic [HF_SUB_LINE_W-1:0] line);
      poison_entry_t entry;
      entry.subch = HF_SUBCH_W'(subch);
      entry.line  = line;
      if (poison.size() >= poison_depth) return;
      if (poison_last_valid && poison_last.subch == entry.subch && poison_last.line == line) return;
      poison.push_back(entry);
      poison_last = entry;
      poison_last_valid = 1;
      if (poison.size() == poison_depth) begin
        hf_event_t full;
        full = '0;
        full.kind = HF_EV_POISON_FULL;
        full.dev = NoDevice;
        full.info = HF_EVENT_INFO_W'(poison_depth);
        events.push_back(full);
      end
    endfunction

    // Raise a bucket and apply the marking rule
    function void raise_bucket(int subch, int rank, int dev, int count);
      int index;
      int rank_index;
      int old;
      hf_event_t ev;
      index = device_index(subch, rank, dev);
      rank_index = subch * HF_RANKS + rank;
      old = bucket[index];
      bucket[index] = add_sat(old, count);
      ev = '0;
      ev.subch = HF_SUBCH_W'(subch);
      ev.rank = HF_RANK_W'(rank);
      ev.dev = HF_DEV_W'(dev);
      ev.info = HF_EVENT_INFO_W'(bucket[index]);
      if (bucket[index] > threshold && !failed[rank_index]) begin
        failed[rank_index] = 1;
        failed_dev[rank_index] = dev;
        ev.kind = HF_EV_DEV_FAILED;
        events.push_back(ev);
        if (spare_en) begin
          spare_t spare;
          spare.subch = HF_SUBCH_W'(subch);
          spare.rank  = HF_RANK_W'(rank);
          spare.dev   = HF_DEV_W'(dev);
          spares.push_back(spare);
        end
      end else if (bucket[index] > threshold && old <= threshold && failed[rank_index] &&
                   failed_dev[rank_index] != dev) begin
        ev.kind = HF_EV_DEV_REFUSED;
        events.push_back(ev);
      end
    endfunction

    // A correction record of subchannel s
    function void record(int subch, hf_corr_rec_t rec);
      hf_event_t ev;
      int rank;
      rank = int'(rec.line[HF_SUB_LINE_W-1-:HF_RANK_W]);

      // A demand scrub only enters a line it could not read in the poison list
      if (rec.demand) begin
        if (rec.axi_err || rec.uncorr) add_poison(subch, rec.line);
        return;
      end

      ev = '0;
      ev.kind = rec.axi_err ? HF_EV_RD_ERR : rec.uncorr ? HF_EV_UNCORR : HF_EV_CORRECTED;
      ev.subch = HF_SUBCH_W'(subch);
      ev.rank = HF_RANK_W'(rank);
      ev.dev = (rec.axi_err || rec.uncorr) ? NoDevice : top_device(rec);
      if (rec.kind == HF_KIND_HOST || rec.kind == HF_KIND_RMW) ev.hosts = 8'(1) << rec.host;
      ev.info = rec.line;

      // Skip the event of a line corrected on the failed group alone
      if (rec.axi_err || rec.uncorr || !rec.failed_only) events.push_back(ev);
      if (rec.axi_err || rec.uncorr) add_poison(subch, rec.line);
      if (rec.axi_err) return;
      if (rec.uncorr) begin
        for (int d = 0; d < HF_DEVICES; d++) begin
          int index;
          index = device_index(subch, rank, d);
          uncorr[index] = add_sat(uncorr[index], 1);
        end
        return;
      end
      for (int d = 0; d < HF_DEVICES; d++) begin
        int count;
        int index;
        count = int'(rec.dev_count[d]);
        if (count == 0) continue;
        index = device_index(subch, rank, d);
        corr[index] = add_sat(corr[index], count);
        if (!rec.failed_only) raise_bucket(subch, rank, d, count);
      end
    endfunction

    function void write_error(int subch, int host);
      hf_event_t ev;
      ev = '0;
      ev.kind = HF_EV_WR_ERR;
      ev.subch = HF_SUBCH_W'(subch);
      ev.hosts = 8'(1) << host;
      events.push_back(ev);
    endfunction

    function void violation(int host, hf_viol_t viol);
      hf_event_t ev;
      ev = '0;
      ev.kind = HF_EV_FIREWALL;
      ev.subch = viol.subch;
      ev.rank = viol.line[HF_SUB_LINE_W-1-:HF_RANK_W];
      ev.dev = HF_DEV_W'(viol.write);
      ev.hosts = 8'(1) << host;
      ev.info = viol.line;
      events.push_back(ev);
    endfunction

    function void unit_event(hf_event_t ev);
      events.push_back(ev);
    endfunction

    // One leak sweep
    function void leak();
      foreach (bucket[i]) if (bucket[i] > 0) bucket[i]--;
    endfunction
  endclass

endpackage
