// Top-level testbench shared state

package hf_tb_pkg;
  import hf_pkg::*;

  localparam hf_cfg_t Cfg = HF_CFG_BUILD;
  localparam int NumHosts = Cfg.NumHosts;
  localparam int NumSubch = Cfg.NumSubch;
  localparam int RspCreditMax = Cfg.RspCreditMax;
  localparam int IngressDepth = Cfg.IngressDepth;
  localparam longint PartitionLoadCycles = 512;
  localparam longint TimeoutCycles = longint'(Cfg.TimeoutTicks) * Cfg.TimeoutPrescale;
  localparam int MaxPrinted = 30;

  // Fields of the model's expectation word
  localparam int ExpStatusMask = 'h7;
  localparam int ExpKind = 1 << 3;
  localparam int ExpPoison = 1 << 4;
  localparam int ExpPoisonOk = 1 << 6;
  localparam int ExpUnknown = 1 << 7;
  localparam int ExpVersions = 1 << 10;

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
  import "DPI-C" function longint hf_model_last_seq();
  import "DPI-C" function void hf_model_write_done(
    input int subch,
    input longint line,
    input longint seq
  );
  import "DPI-C" function void hf_model_host_lost(input int host);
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
    output bit [HF_DATA_W-1:0] data,
    output bit [HF_CHECK_W-1:0] user
  );
  import "DPI-C" function int hf_mem_write(
    input int subch,
    input longint line,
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
  import "DPI-C" function int hf_model_check_memory(output int checked);
  import "DPI-C" function int hf_model_stat(input int which);
  import "DPI-C" function void hf_model_finish(input int status);

  // Tag choices of a queued request besides a fixed tag
  localparam int AnyTag = -1;
  localparam int ReuseTag = -2;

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
  } dir_req_t;

  // Set once the register block is in the build; APB answers PSLVERR without it
  localparam bit RegsBuilt = 1'b0;

  // Registers the tests use
  localparam logic [HF_APB_ADDR_W-1:0] RegId = 16'h0000;
  localparam logic [HF_APB_ADDR_W-1:0] RegCommit = 16'h0008;
  localparam logic [HF_APB_ADDR_W-1:0] RegHostCtrl = 16'h1080;
  localparam logic [HF_APB_ADDR_W-1:0] RegHostStride = 16'h0100;
  localparam logic [HF_APB_DATA_W-1:0] IdValue = 32'h4846_5043;
  localparam int HostCtrlRst = 8;
  localparam int HostCtrlDrain = 9;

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
    int                       rst_host;
    bit                       rst_value;
  } apb_op_t;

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
  longint rd_lat_count[NumHosts];
  int last_latency[NumHosts];

  // Memory knobs
  int rd_latency[NumSubch];
  int wr_latency[NumSubch];
  int latency_jitter[NumSubch];
  int ar_ready_pct[NumSubch];
  int aw_ready_pct[NumSubch];
  int w_ready_pct[NumSubch];
  bit reorder[NumSubch];

  // Memory measurements
  longint ar_count[NumSubch];
  longint aw_count[NumSubch];
  longint last_ar_cycle[NumSubch];
  longint last_r_cycle[NumSubch];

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

  apb_op_t apb_q[$];
  bit apb_busy = 1'b0;
  bit apb_at_release = 1'b0;
  longint apb_setup_cycle = -1;
  int apb_completed = 0;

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
    addr = '0;
    addr[5:0] = index[5:0];
    addr[8:6] = subch[2:0];
    addr[31:9] = index[28:6];
    return addr;
  endfunction

  function automatic int total_outstanding();
    int sum = 0;
    for (int h = 0; h < NumHosts; h++) sum += outstanding[h];
    return sum;
  endfunction

endpackage
