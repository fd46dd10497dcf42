// Top-level testbench shared state

package hf_tb_pkg;
  import hf_pkg::*;

`ifdef HF_TB_PNR
  localparam hf_cfg_t Cfg = hf_pnr_pkg::HF_PNR_CFG;
`else
  localparam hf_cfg_t Cfg = HF_CFG_BUILD;
`endif
  localparam int NumHosts = Cfg.NumHosts;
  localparam int NumSubch = Cfg.NumSubch;
  localparam int RspCreditMax = Cfg.RspCreditMax;
  localparam int IngressDepth = Cfg.IngressDepth;
  localparam longint PartitionLoadCycles = 512;
  localparam longint TimeoutCycles = longint'(Cfg.TimeoutTicks) * Cfg.TimeoutPrescale;
  localparam int MaxPrinted = 30;
  localparam int SubchBits = $clog2(NumSubch);

  // Fields of the model's expectation word
  localparam int ExpStatusMask = 'h7;
  localparam int ExpKind = 1 << 3;
  localparam int ExpPoison = 1 << 4;
  localparam int ExpPoisonOk = 1 << 6;
  localparam int ExpUnknown = 1 << 7;
  localparam int ExpVersions = 1 << 10;
  localparam int ExpRace = 1 << 11;

  // How far a timed-out violation got, and whether its model event must be in the queue
  localparam int FwInIngress = 0;
  localparam int FwUnknown = 1;
  localparam int FwChecked = 2;
  localparam int EvRequired = 0;
  localparam int EvOptional = 1;
  localparam int EvWithdrawn = 2;

  // Model counters
  localparam int StatReads = 0;
  localparam int StatClean = 1;
  localparam int StatCorrected = 2;
  localparam int StatPoison = 3;
  localparam int StatUncorr = 4;
  localparam int StatAxiErr = 5;
  localparam int StatMiscorrect = 6;
  localparam int StatUnknown = 7;
  localparam int StatWrites = 8;
  localparam int StatPartial = 9;
  localparam int StatDecodeErr = 10;
  localparam int StatPermErr = 11;
  localparam int StatMemErr = 12;

  localparam int FaultXor = 0;
  localparam int FaultStuck = 1;

  typedef logic [HF_DATA_W-1:0] line_data_t;
  typedef logic [HF_CHECK_W-1:0] check_t;

  // Reference model
  import "DPI-C" function void hf_model_init(
    input int num_hosts,
    input int num_subch,
    input int corrector
  );
  import "DPI-C" function int hf_model_corrector();
  import "DPI-C" function int hf_model_request(
    input int host,
    input int opcode,
    input longint addr,
    input longint mask,
    input int poison,
    input bit [HF_DATA_W-1:0] data,
    output int subch,
    output longint line,
    output bit [HF_DATA_W-1:0] exp_data
  );
  import "DPI-C" function void hf_model_line_lost(
    input int subch,
    input longint line
  );
  import "DPI-C" function void hf_model_write_timeout(
    input int host,
    input int subch,
    input longint line,
    input longint seq
  );
  import "DPI-C" function longint hf_model_last_seq();
  import "DPI-C" function int hf_model_last_firewall();
  import "DPI-C" function longint hf_model_reads_over_background();
  import "DPI-C" function void hf_model_firewall_timeout(
    input int index,
    input int reached
  );
  import "DPI-C" function void hf_model_write_done(
    input int subch,
    input longint line,
    input longint seq
  );
  import "DPI-C" function void hf_model_host_lost(input int host);
  import "DPI-C" function void hf_model_host_retired(input int host);
  import "DPI-C" function void hf_model_withdraw(
    input int opcode,
    input int subch,
    input longint line,
    input longint seq,
    input int undo
  );
  import "DPI-C" function int hf_model_read_check(
    input longint seq,
    input bit [HF_DATA_W-1:0] data,
    input int poison
  );
  import "DPI-C" function int hf_model_versions(
    input int subch,
    input longint line
  );
  import "DPI-C" function int hf_model_decode(
    input int host,
    input longint addr,
    output int subch,
    output longint line
  );
  import "DPI-C" function int hf_mem_read(
    input int subch,
    input longint line,
    input int id,
    output bit [HF_DATA_W-1:0] data,
    output bit [HF_CHECK_W-1:0] user
  );
  import "DPI-C" function void hf_model_port_reset(input int subch);
  import "DPI-C" function int hf_mem_write(
    input int subch,
    input longint line,
    input int id,
    input bit [HF_DATA_W-1:0] data,
    input bit [HF_CHECK_W-1:0] user
  );
  import "DPI-C" function void hf_model_set_fault(
    input int subch,
    input int rank,
    input int device,
    input int mode,
    input longint pattern
  );
  import "DPI-C" function void hf_model_clear_faults();
  import "DPI-C" function void hf_model_set_resp_err(
    input int subch,
    input longint line,
    input int rresp,
    input int bresp
  );
  import "DPI-C" function void hf_model_set_window(
    input int host,
    input int index,
    input int valid,
    input longint base,
    input longint size,
    input int ways_log2,
    input int gran_4k,
    input int first_subch,
    input int local_base
  );
  import "DPI-C" function void hf_model_default_map();
  import "DPI-C" function int hf_model_ext_cmd(
    input int op,
    input int ext,
    input int owner,
    input int share
  );
  import "DPI-C" function void hf_model_ext_settled(
    input int ext,
    input int timed_out
  );
  import "DPI-C" function int hf_model_ext_state(input int ext);
  import "DPI-C" function int hf_model_last_undo();
  import "DPI-C" function void hf_model_undo(input int id);
  import "DPI-C" function void hf_model_read_moved(
    input longint seq,
    input int subch,
    input longint line,
    input int ok,
    input int new_subch,
    input longint new_line,
    input int new_ok
  );
  import "DPI-C" function int hf_model_peek(
    input int host,
    input int opcode,
    input longint addr,
    output int subch,
    output longint line,
    output bit [HF_DATA_W-1:0] exp_data
  );
  import "DPI-C" function void hf_model_set_inject(
    input int enable,
    input int once,
    input int subch,
    input int rank,
    input int device,
    input longint pattern
  );
  import "DPI-C" function int hf_model_inject_fired();
  import "DPI-C" function int hf_model_check_memory(output int checked);
  import "DPI-C" function int hf_model_stat(input int which);
  import "DPI-C" function void hf_model_finish(input int status);

  // Inline encryption in the reference model
  import "DPI-C" function void hf_model_set_encrypt(input int enable);
  import "DPI-C" function void hf_model_set_build(input int build);
  import "DPI-C" function int hf_model_encrypt();
  import "DPI-C" function int hf_model_ext_cmd_key(
    input int op,
    input int ext,
    input int owner,
    input int share,
    input int key_id
  );
  import "DPI-C" function int hf_model_ext_event(output int head0);
  import "DPI-C" function int hf_model_ext_reasons();
  import "DPI-C" function int hf_model_ext_key(input int ext);
  import "DPI-C" function int hf_model_key_cmd(
    input int op,
    input int key_id,
    input int owner,
    input bit [HF_AES_W-1:0] k1,
    input bit [HF_AES_W-1:0] k2,
    input int blocked
  );
  import "DPI-C" function void hf_model_key_settled();
  import "DPI-C" function int hf_model_key_event(output int head0);
  import "DPI-C" function int hf_model_key_reasons();
  import "DPI-C" function int hf_model_key_status();
  import "DPI-C" function int hf_model_key_info(input int key_id);
  import "DPI-C" function int hf_model_line_word(
    input int subch,
    input longint line,
    output bit [HF_DATA_W-1:0] data,
    output bit [HF_CHECK_W-1:0] user
  );

  // Register map from the C register header
  import "DPI-C" function int hf_regs_count();
  import "DPI-C" function int hf_regs_entry(
    input  int index,
    output int offset,
    output int kind,
    output int unit,
    output int mask,
    output int reset_value
  );
  import "DPI-C" function string hf_regs_name(input int index);
  import "DPI-C" function int hf_regs_offset(input string name);
  import "DPI-C" function longint hf_regs_const(
    input string name,
    output int found
  );

  localparam int RegCfg = 0;
  localparam int RegRoConst = 1;
  localparam int RegRo = 2;
  localparam int RegWo = 3;
  localparam int RegIndirect = 4;
  localparam int UnitScrub = 1;
  localparam int UnitSparing = 2;
  localparam int UnitExtent = 3;

  // Tag choices of a queued request besides a fixed tag
  localparam int AnyTag = -1;
  localparam int ReuseTag = -2;

  // Timing of a queued request against a port reset, a response or a response credit. The
  // host link sends the Rsp and Reg kinds at the falling edge of the cycle that shows the
  // event, so the beat lies in that cycle.
  typedef enum int {
    EdgeNone,
    EdgeRstBefore,
    EdgeRstSame,
    EdgeRstAfter,
    EdgeRegSetup,
    EdgeRegAccess,
    EdgeRegFirst,
    EdgeRspReuse,
    EdgeCreditFirst
  } edge_e;

  // Request queued by a test for one host
  typedef struct {
    logic [2:0]                opcode;
    logic [HF_HOST_LINE_W-1:0] addr;
    logic [HF_MASK_W-1:0]      mask;
    logic                      poison;
    line_data_t                data;
    int                        tag;
    bit                        violation;
    bit                        ignore_credit;
    bit                        wait_idle;
    int                        edge_kind;
    int                        rst_hold;
    bit                        reserve;
  } dir_req_t;

  // Registers the tests use
  localparam logic [HF_APB_ADDR_W-1:0] RegId = 16'h0000;
  localparam logic [HF_APB_DATA_W-1:0] IdValue = 32'h4846_5043;

  // What the APB checker expects of an access besides its timing
  typedef enum int {
    ApbRandom,
    ApbReadId,
    ApbCfgWrite
  } apb_check_e;

  // APB access queued by a test
  typedef struct {
    bit                       write;
    logic [HF_APB_ADDR_W-1:0] addr;
    logic [HF_APB_DATA_W-1:0] data;
    apb_check_e               check;
    bit                       has_expect;
    logic [HF_APB_DATA_W-1:0] expect_value;
    logic [HF_APB_DATA_W-1:0] expect_mask;
  } apb_op_t;

  // Register of the map as the testbench keeps it
  typedef struct {
    string       name;
    int          kind;
    int          unit;
    logic [31:0] mask;
    logic [31:0] reset_value;
  } reg_entry_t;

  // Run state, initialized here because the testbench also starts from random values
  longint cycle = 0;
  longint progress = 0;
  int passed = 0;
  int failed = 0;
  int printed = 0;
  int reset_count = 0;

  // Host knobs
  bit gen_en[NumHosts];
  int issue_pct[NumHosts];
  int rd_pct[NumHosts];
  int ptl_pct[NumHosts];
  int poison_pct[NumHosts];
  int miss_pct[NumHosts];
  int hot_pct[NumHosts];
  int credit_pct[NumHosts];
  bit credit_hold[NumHosts];
  bit credit_extra[NumHosts];
  int max_outstanding[NumHosts];
  bit timeout_ok[NumHosts];
  bit expect_fatal[NumHosts];
  logic [NumSubch-1:0] subch_mask[NumHosts];
  logic [HF_HOST_LINE_W-1:0] hot_lines[NumHosts][$];
  dir_req_t dir_q[NumHosts][$];

  // Host status and measurements
  int outstanding[NumHosts];
  int credits_held[NumHosts];
  int rsp_given[NumHosts];
  bit fatal_seen[NumHosts];
  longint fatal_cycle[NumHosts];
  longint violation_cycle[NumHosts];
  longint rsp_count[NumHosts];
  longint timeout_count[NumHosts];
  longint rd_lat_sum[NumHosts];
  longint credits_total[NumHosts];
  longint sent_total[NumHosts];
  int fw_timeout_ingress[NumHosts];
  int fw_timeout_left[NumHosts];
  int credit_reserve[NumHosts];
  int discarded[NumHosts];
  int edge_sent[NumHosts];
  longint edge_wire_cycle[NumHosts];
  longint pulse_wire_cycle[NumHosts];
  longint record_wire_cycle[NumHosts];
  longint rsp_wire_cycle[NumHosts][int];
  longint rd_lat_count[NumHosts];
  int last_latency[NumHosts];

  // Timeout limits of the active TIMEOUT_PRESCALE and TIMEOUT_TICKS
  longint timeout_early = (longint'(Cfg.TimeoutTicks) - 1) * Cfg.TimeoutPrescale;
  longint timeout_late = TimeoutCycles + 2 * Cfg.TimeoutPrescale;

  // Memory knobs
  int rd_latency[NumSubch];
  int wr_latency[NumSubch];
  int latency_jitter[NumSubch];
  int ar_ready_pct[NumSubch];
  int aw_ready_pct[NumSubch];
  int w_ready_pct[NumSubch];
  bit reorder[NumSubch];
  // Background write-backs whose B the memory holds, keyed by subchannel and line
  bit bg_b_hold[longint];

  // Memory measurements
  longint ar_count[NumSubch];
  longint aw_count[NumSubch];
  // Host commands open on each subchannel port and the most seen at once
  int host_rd_open[NumSubch];
  int host_wr_open[NumSubch];
  int host_rd_peak[NumSubch];
  int host_wr_peak[NumSubch];
  // Host commands accepted on each subchannel port since reset
  longint host_ar_total[NumSubch];
  longint host_aw_total[NumSubch];
  // Host commands and answered requests of each host on each subchannel. A command is
  // counted for the host with requests open on its extent, which the static partition makes
  // unique.
  longint host_subch_ar[NumHosts][NumSubch];
  longint host_subch_aw[NumHosts][NumSubch];
  longint host_subch_rd_rsp[NumHosts][NumSubch];
  longint host_subch_wr_rsp[NumHosts][NumSubch];
  longint unowned_cmds;
  // Last host read of each subchannel
  longint host_ar_cycle[NumSubch];
  longint host_ar_line[NumSubch];
  int host_ar_id[NumSubch];
  longint host_r_cycle[NumSubch];

  // Port reset as each host link sees it
  bit reg_rst[NumHosts];
  bit prst_active[NumHosts];
  bit prst_ever[NumHosts];
  int prst_count[NumHosts];
  int prst_old[NumHosts];
  longint prst_req_cycle[NumHosts];
  longint prst_done_cycle[NumHosts];
  longint prst_exit_cycle[NumHosts];
  longint first_credit_cycle[NumHosts];
  longint first_req_cycle[NumHosts];
  int old_tags[NumHosts][$];

  // Lines that a discarded write beat addresses, keyed by subchannel and line; an AW to one
  // of them fails the test
  bit forbid_write[longint];
  int forbid_hits = 0;

  apb_op_t apb_q[$];
  bit apb_busy = 1'b0;
  bit apb_at_release = 1'b0;
  longint apb_setup_cycle = -1;
  int apb_completed = 0;

  // Register model: shadow and active words of every configuration register
  reg_entry_t reg_table[int];
  logic [31:0] reg_shadow[int];
  logic [31:0] reg_active[int];
  logic [31:0] reg_const_cache[string];
  longint apb_reads = 0;
  longint apb_writes = 0;
  longint apb_refused = 0;
  longint apb_last_read_cycle = 0;
  logic [31:0] apb_last_read = '0;
  bit apb_last_err = 1'b0;

  // Status registers hold their reset values from rst_ni until the first request beat, port
  // reset or register write
  bit status_at_reset = 1'b0;
  longint status_reset_reads = 0;

  // Commit seen by the testbench: the cycle from which new requests use the new map
  longint commit_cycle = -1;
  int commit_epoch = 0;
  bit commit_moves = 1'b0;
  longint commit_count = 0;
  longint map_old_only = 0;
  longint map_new_only = 0;
  longint map_either = 0;

  // Extent commands: cycle of the last command per extent, and open requests per host and extent
  longint ext_cmd_cycle[int];
  int ext_open[int];
  longint race_refused[NumHosts];

  function automatic void tb_error(string msg);
    failed++;
    if (printed < MaxPrinted) $display("[%0d] ERROR %s", cycle, msg);
    else if (printed == MaxPrinted) $display("[%0d] further errors not printed", cycle);
    printed++;
  endfunction

  function automatic void note_progress();
    progress++;
  endfunction

  function automatic void tb_pass(int count = 1);
    passed += count;
  endfunction

  // Draw from a xorshift generator
  function automatic logic [63:0] rng_next(ref logic [63:0] state);
    /*verilator no_inline_task*/
    state = state ^ (state << 13);
    state = state ^ (state >> 7);
    state = state ^ (state << 17);
    return state;
  endfunction

  function automatic int unsigned rng_below(ref logic [63:0] state, input int unsigned bound);
    /*verilator no_inline_task*/
    logic [63:0] value = rng_next(state);
    return (bound == 0) ? 0 : int'({32'b0, value[62:31]} % 64'(bound));
  endfunction

  function automatic logic [63:0] rng_seed(int unsigned seed, int unsigned stream);
    /*verilator no_inline_task*/
    logic [63:0] state = {32'(seed) ^ 32'h9e3779b9, 32'(stream) ^ 32'h7f4a7c15};
    if (state == '0) state = 64'h1;
    for (int i = 0; i < 8; i++) void'(rng_next(state));
    return state;
  endfunction

  function automatic line_data_t rng_line(ref logic [63:0] state);
    /*verilator no_inline_task*/
    line_data_t value;
    for (int i = 0; i < HF_DATA_W / 64; i++) value[64*i+:64] = rng_next(state);
    return value;
  endfunction

  // Host line address of line index on one subchannel in the default map
  function automatic logic [HF_HOST_LINE_W-1:0] host_addr(int unsigned subch, longint index);
    /*verilator no_inline_task*/
    logic [HF_HOST_LINE_W-1:0] addr;
    addr = HF_HOST_LINE_W'(index[28:6]) << (6 + SubchBits);
    addr[5:0] = index[5:0];
    addr = addr | (HF_HOST_LINE_W'(subch % NumSubch) << 6);
    return addr;
  endfunction

  function automatic logic [31:0] reg_const(string name);
    int found;
    longint value;
    if (reg_const_cache.exists(name)) return reg_const_cache[name];
    value = hf_regs_const(name, found);
    if (found == 0) tb_error($sformatf("register header has no constant %s", name));
    reg_const_cache[name] = 32'(value);
    return 32'(value);
  endfunction

  function automatic int reg_offset(string name);
    int offset;
    offset = hf_regs_offset(name);
    if (offset < 0) tb_error($sformatf("register header has no register %s", name));
    return offset;
  endfunction

  function automatic bit reg_present(int unit);
    case (unit)
      UnitScrub: return Cfg.ScrubEn;
      UnitSparing: return Cfg.SparingEn;
      UnitExtent: return Cfg.ExtentMgrEn;
      default: return 1'b1;
    endcase
  endfunction

`ifdef HF_TB_PNR
  // Fit the counts in BUILD and the default windows to the layout build
  function automatic void reg_fit_build();
    reg_entry_t entry;
    int offset;
    offset = reg_offset("BUILD");
    entry = reg_table[offset];
    entry.reset_value[11:8] = 4'(NumHosts);
    entry.reset_value[19:16] = 4'(NumSubch);
    reg_table[offset] = entry;
    for (int h = 0; h < NumHosts; h++) begin
      offset = reg_offset($sformatf("WIN_SIZE[%0d][0]", h));
      entry = reg_table[offset];
      entry.reset_value = entry.reset_value / reg_const("HF_PMC_SUBCH") * NumSubch;
      reg_table[offset] = entry;
      offset = reg_offset($sformatf("WIN_CTRL[%0d][0]", h));
      entry = reg_table[offset];
      entry.reset_value = (entry.reset_value & ~reg_const("HF_PMC_WIN_CTRL_WAYS_MASK")) |
          (SubchBits << reg_const("HF_PMC_WIN_CTRL_WAYS_SHIFT"));
      reg_table[offset] = entry;
    end
  endfunction

  // Registers of hosts, subchannels and devices that the layout build leaves out
  function automatic bit reg_outside_build(string name);
    int open = -1;
    int index;
    string prefix;
    for (int i = 0; i < name.len() && open < 0; i++) if (name.getc(i) == "[") open = i;
    if (open < 0) return 1'b0;
    prefix = name.substr(0, open - 1);
    index  = name.substr(open + 1, name.len() - 1).atoi();
    if (prefix == "WIN_BASE" || prefix == "WIN_SIZE" || prefix == "WIN_CTRL" ||
        prefix == "HOST_CTRL" || prefix == "HOST_STATUS") begin
      return index >= NumHosts;
    end
    if (prefix == "DEV_CORR" || prefix == "DEV_UNCORR")
      return index >= NumSubch * HF_RANKS * HF_DEVICES;
    if (prefix == "POISON_LINE" || prefix == "POISON_INFO") return 1'b0;
    return index >= NumSubch;
  endfunction
`endif

  // Load the register table and return the model to its reset values
  function automatic void reg_model_reset();
    reg_entry_t entry;
    int offset;
    int kind;
    int unit;
    int mask;
    int reset_value;
    if (reg_table.size() == 0) begin
      for (int i = 0; i < hf_regs_count(); i++) begin
        void'(hf_regs_entry(i, offset, kind, unit, mask, reset_value));
        entry.name = hf_regs_name(i);
        entry.kind = kind;
        entry.unit = unit;
        entry.mask = mask;
        entry.reset_value = reset_value;
        if (entry.name == "BUILD" && !Cfg.ScrubEn) begin
          entry.reset_value = reg_const("HF_PMC_BUILD_MINIMAL_VALUE");
        end
        reg_table[offset] = entry;
      end
`ifdef HF_TB_PNR
      reg_fit_build();
`endif
    end
    foreach (reg_table[offset]) begin
      if (reg_table[offset].kind == RegCfg) begin
        reg_shadow[offset] = reg_table[offset].reset_value;
        reg_active[offset] = reg_table[offset].reset_value;
      end
    end
    commit_cycle = -1;
    timeout_early = (longint'(Cfg.TimeoutTicks) - 1) * Cfg.TimeoutPrescale;
    timeout_late = TimeoutCycles + 2 * Cfg.TimeoutPrescale;
    status_at_reset = 1'b1;
  endfunction

  // Expected PSLVERR of an access
  function automatic bit reg_refused(bit write, int addr);
    if (!reg_table.exists(addr)) return 1'b1;
    if (!reg_present(reg_table[addr].unit)) return 1'b1;
`ifdef HF_TB_PNR
    if (reg_outside_build(reg_table[addr].name)) return 1'b1;
`endif
    if (write) return reg_table[addr].kind inside {RegRo, RegRoConst, RegIndirect};
    return reg_table[addr].kind == RegWo;
  endfunction

  // Copy the shadow words and give the model the new decoder map
  function automatic void reg_apply_commit();
    logic [31:0] base;
    logic [31:0] size;
    logic [31:0] ctrl;
    int ext_cmd;

    // Note whether the commit changes where or how host data is stored
    commit_moves = 1'b0;
    foreach (reg_shadow[offset]) begin
      if (reg_shadow[offset] != reg_active[offset] &&
          (reg_table[offset].name.substr(0, 3) == "WIN_" ||
           reg_table[offset].name.substr(0, 3) == "INJ_")) begin
        commit_moves = 1'b1;
      end
    end

    // A commit re-arms an injection that has fired, and may start an extent command
    if ((reg_shadow[reg_offset("INJ_CTRL")] & reg_const("HF_PMC_INJ_CTRL_EN")) != 0) begin
      commit_moves = 1'b1;
    end
    if (Cfg.ExtentMgrEn &&
        (reg_shadow[reg_offset("EXT_CMD")] & reg_const("HF_PMC_EXT_CMD_GO")) != 0) begin
      commit_moves = 1'b1;
    end
    foreach (reg_shadow[offset]) reg_active[offset] = reg_shadow[offset];
    if (Cfg.ExtentMgrEn) begin
      ext_cmd = reg_offset("EXT_CMD");
      reg_shadow[ext_cmd] &= ~reg_const("HF_PMC_EXT_CMD_GO");
      reg_active[ext_cmd] &= ~reg_const("HF_PMC_EXT_CMD_GO");
    end
    if (Cfg.SparingEn) begin
      reg_shadow[reg_offset("SPARE_CTRL")] &= ~reg_const("HF_PMC_SPARE_CTRL_RESTART");
      reg_active[reg_offset("SPARE_CTRL")] &= ~reg_const("HF_PMC_SPARE_CTRL_RESTART");
    end
    for (int h = 0; h < NumHosts; h++) begin
      for (int w = 0; w < HF_WINDOWS; w++) begin
        base = reg_active[reg_offset($sformatf("WIN_BASE[%0d][%0d]", h, w))];
        size = reg_active[reg_offset($sformatf("WIN_SIZE[%0d][%0d]", h, w))];
        ctrl = reg_active[reg_offset($sformatf("WIN_CTRL[%0d][%0d]", h, w))];
        hf_model_set_window(
            h, w, int'((base & reg_const("HF_PMC_WIN_BASE_VALID")) != 0),
            longint'((base & reg_const("HF_PMC_WIN_BASE_BASE_MASK")) >> reg_const(
            "HF_PMC_WIN_BASE_BASE_SHIFT")), longint'(size & reg_const("HF_PMC_WIN_SIZE_MASK")),
            int'((ctrl & reg_const("HF_PMC_WIN_CTRL_WAYS_MASK")) >> reg_const(
            "HF_PMC_WIN_CTRL_WAYS_SHIFT")), int'((ctrl & reg_const("HF_PMC_WIN_CTRL_GRAN_4K"
            )) != 0), int'((ctrl & reg_const("HF_PMC_WIN_CTRL_FIRST_MASK")) >> reg_const(
            "HF_PMC_WIN_CTRL_FIRST_SHIFT")), int'((ctrl & reg_const("HF_PMC_WIN_CTRL_LOCAL_MASK"
            )) >> reg_const("HF_PMC_WIN_CTRL_LOCAL_SHIFT")));
      end
    end
    ctrl = reg_active[reg_offset("INJ_CTRL")];
    hf_model_set_inject(
        int'((ctrl & reg_const("HF_PMC_INJ_CTRL_EN")) != 0), int'((ctrl & reg_const(
        "HF_PMC_INJ_CTRL_ONCE")) != 0), int'((ctrl & reg_const("HF_PMC_INJ_CTRL_SUBCH_MASK"
        )) >> reg_const("HF_PMC_INJ_CTRL_SUBCH_SHIFT")), int'((ctrl & reg_const(
        "HF_PMC_INJ_CTRL_RANK_MASK")) >> reg_const("HF_PMC_INJ_CTRL_RANK_SHIFT")),
        int'((ctrl & reg_const("HF_PMC_INJ_CTRL_DEV_MASK")) >> reg_const("HF_PMC_INJ_CTRL_DEV_SHIFT"
        )), longint'({
        reg_active[reg_offset("INJ_PATTERN_HI")], reg_active[reg_offset("INJ_PATTERN_LO")]}));
    commit_epoch++;
    commit_count++;
  endfunction

  // Apply a pending commit once its cycle has come, whichever model gets there first
  function automatic void sync_commit();
    if (commit_cycle >= 0 && cycle >= commit_cycle) begin
      commit_cycle = -1;
      reg_apply_commit();
    end
  endfunction

  function automatic int extent_of(int subch, longint line);
    /*verilator no_inline_task*/
    return subch * 1024 + int'(line >> HF_EXT_LINE_W);
  endfunction

  function automatic void open_count(int host, int ext, int delta);
    int key = host * HF_EXTENTS + ext;
    if (!ext_open.exists(key)) ext_open[key] = 0;
    ext_open[key] += delta;
  endfunction

  // Count a host command on a subchannel port for the host with requests open on its extent
  function automatic void note_host_cmd(int subch, longint line, bit write);
    int ext = extent_of(subch, line);
    for (int h = 0; h < NumHosts; h++) begin
      if (ext_open.exists(h * HF_EXTENTS + ext) && ext_open[h * HF_EXTENTS + ext] > 0) begin
        if (write) host_subch_aw[h][subch]++;
        else host_subch_ar[h][subch]++;
        return;
      end
    end
    unowned_cmds++;
  endfunction

  function automatic int total_outstanding();
    int sum = 0;
    for (int h = 0; h < NumHosts; h++) sum += outstanding[h];
    return sum;
  endfunction

endpackage
