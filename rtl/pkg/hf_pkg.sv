// Hoarfrost-PMC shared definitions

package hf_pkg;

  // Line and code geometry
  localparam int unsigned HF_DATA_W = 512;
  localparam int unsigned HF_MASK_W = 64;
  localparam int unsigned HF_CHECK_BYTES = 16;
  localparam int unsigned HF_CHECK_W = 8 * HF_CHECK_BYTES;
  localparam int unsigned HF_CODE_BYTES = 80;
  localparam int unsigned HF_DEVICES = 10;
  localparam int unsigned HF_DEV_W = 4;
  localparam int unsigned HF_DEV_BYTES = 8;
  localparam int unsigned HF_DEV_CNT_W = 4;
  localparam int unsigned HF_RANKS = 4;
  localparam int unsigned HF_RANK_W = 2;

  // Block geometry upper bounds
  localparam int unsigned HF_MAX_HOSTS = 8;
  localparam int unsigned HF_HOST_W = 3;
  localparam int unsigned HF_MAX_SUBCH = 8;
  localparam int unsigned HF_SUBCH_W = 3;
  localparam int unsigned HF_WINDOWS = 8;
  localparam int unsigned HF_WIN_W = 3;

  // Address widths in 64 B lines
  localparam int unsigned HF_HOST_LINE_W = 40;
  localparam int unsigned HF_SUB_LINE_W = 32;
  localparam int unsigned HF_EXT_LINE_W = 22;
  localparam int unsigned HF_EXT_SLOT_W = HF_SUB_LINE_W - HF_EXT_LINE_W;
  localparam int unsigned HF_EXT_W = HF_SUBCH_W + HF_EXT_SLOT_W;
  localparam int unsigned HF_EXTENTS = 1 << HF_EXT_W;
  localparam int unsigned HF_WIN_UNIT_W = HF_HOST_LINE_W - HF_EXT_LINE_W;
  localparam int unsigned HF_RANK_LINE_W = HF_SUB_LINE_W - HF_RANK_W;

  // Transaction identifiers
  localparam int unsigned HF_TAG_W = 8;
  localparam int unsigned HF_TAGS = 1 << HF_TAG_W;
  localparam int unsigned HF_GEN_W = 5;
  localparam int unsigned HF_ENTRY_W = 10;
  localparam int unsigned HF_RCTX_W = 7;
  localparam int unsigned HF_WCTX_W = 6;

  // Arbitration and limits
  localparam int unsigned HF_QOS_W = 2;
  localparam int unsigned HF_QOS_CLASSES = 1 << HF_QOS_W;
  localparam int unsigned HF_WEIGHT_W = 4;
  localparam int unsigned HF_TIMEOUT_W = 16;
  localparam int unsigned HF_CREDIT_W = 6;

  // AXI4 subchannel port
  localparam int unsigned HF_AXI_ID_W = 8;
  localparam int unsigned HF_AXI_ADDR_W = HF_SUB_LINE_W + 6;
  localparam logic [1:0] HF_AXI_OKAY = 2'b00;
  localparam logic [1:0] HF_AXI_SLVERR = 2'b10;
  localparam logic [2:0] HF_AXI_SIZE_64B = 3'd6;
  localparam logic [1:0] HF_AXI_BURST_INCR = 2'b01;

  // APB and MSI
  localparam int unsigned HF_APB_ADDR_W = 16;
  localparam int unsigned HF_APB_DATA_W = 32;
  localparam int unsigned HF_MSI_DATA_W = 32;

  // Error manager, scrubber and extent manager settings
  localparam int unsigned HF_BUCKET_W = 16;
  localparam int unsigned HF_PERIOD_W = 24;
  localparam int unsigned HF_SPARE_RETRY_W = 8;
  localparam int unsigned HF_INJ_W = 8 * HF_DEV_BYTES;
  localparam int unsigned HF_EVENT_INFO_W = HF_SUB_LINE_W;

  // Inline encryption
  localparam int unsigned HF_KEY_ID_W = 6;
  localparam int unsigned HF_MAX_KEY_IDS = 1 << HF_KEY_ID_W;
  localparam int unsigned HF_AES_W = 128;
  localparam int unsigned HF_XTS_BLOCKS = HF_DATA_W / HF_AES_W;
  localparam int unsigned HF_KEY_EXT_CNT_W = HF_EXT_W + 1;
  localparam int unsigned HF_KEY_DATA_WORDS = HF_AES_W / HF_APB_DATA_W;

  // Key store ports for keyed accesses past their last key use
  localparam int unsigned HF_KEY_RETIRE_WRITE = 0;
  localparam int unsigned HF_KEY_RETIRE_READ = 1;
  localparam int unsigned HF_KEY_RETIRE_CORR = 2;
  localparam int unsigned HF_KEY_RETIRE_PORTS = 3;

  // Key store decryption key read ports
  localparam int unsigned HF_KEY_DEC_READ = 0;
  localparam int unsigned HF_KEY_DEC_CORR = 1;
  localparam int unsigned HF_KEY_DEC_PORTS = 2;

  // Poison marking XORed into the check bytes of a poisoned line
  localparam logic [HF_CHECK_W-1:0] HF_POISON_MARK = {16{8'h5a}};

  // Build configuration
  typedef struct packed {
    int unsigned NumHosts;
    int unsigned NumSubch;
    int unsigned IngressDepth;
    int unsigned RspCreditMax;
    int unsigned ErrRspDepth;
    int unsigned TrkEntries;
    int unsigned TrkBanks;
    int unsigned TrkReserved;
    int unsigned TrkHostMax;
    int unsigned HostQDepth;
    int unsigned RdCtx;
    int unsigned WrCtx;
    int unsigned RdCtxHostCap;
    int unsigned WrCtxHostCap;
    int unsigned RdCtxRsv;
    int unsigned WrCtxRsv;
    int unsigned PendingDepth;
    int unsigned CplDepth;
    int unsigned TimeoutPrescale;
    int unsigned TimeoutTicks;
    int unsigned EventDepth;
    int unsigned PoisonDepth;
    int unsigned SpareInFlight;
    bit ScrubEn;
    bit SparingEn;
    bit ExtentMgrEn;
    int unsigned KeyIds;
    bit EncryptEn;
  } hf_cfg_t;

  localparam hf_cfg_t HF_CFG_DEFAULT = '{
      NumHosts: 8,
      NumSubch: 8,
      IngressDepth: 16,
      RspCreditMax: 32,
      ErrRspDepth: 4,
      TrkEntries: 1024,
      TrkBanks: 8,
      TrkReserved: 32,
      TrkHostMax: 256,
      HostQDepth: 8,
      RdCtx: 128,
      WrCtx: 64,
      RdCtxHostCap: 32,
      WrCtxHostCap: 16,
      RdCtxRsv: 8,
      WrCtxRsv: 8,
      PendingDepth: 4,
      CplDepth: 16,
      TimeoutPrescale: 256,
      TimeoutTicks: 255,
      EventDepth: 64,
      PoisonDepth: 256,
      SpareInFlight: 8,
      ScrubEn: 1'b1,
      SparingEn: 1'b1,
      ExtentMgrEn: 1'b1,
      KeyIds: 64,
      EncryptEn: 1'b0
  };

  localparam hf_cfg_t HF_CFG_MINIMAL = '{
      NumHosts: 8,
      NumSubch: 8,
      IngressDepth: 16,
      RspCreditMax: 32,
      ErrRspDepth: 4,
      TrkEntries: 1024,
      TrkBanks: 8,
      TrkReserved: 32,
      TrkHostMax: 256,
      HostQDepth: 8,
      RdCtx: 128,
      WrCtx: 64,
      RdCtxHostCap: 32,
      WrCtxHostCap: 16,
      RdCtxRsv: 8,
      WrCtxRsv: 8,
      PendingDepth: 4,
      CplDepth: 16,
      TimeoutPrescale: 256,
      TimeoutTicks: 255,
      EventDepth: 64,
      PoisonDepth: 256,
      SpareInFlight: 8,
      ScrubEn: 1'b0,
      SparingEn: 1'b0,
      ExtentMgrEn: 1'b0,
      KeyIds: 64,
      EncryptEn: 1'b0
  };

  // Shipped build selected at compile time
`ifdef HF_BUILD_MINIMAL
  localparam hf_cfg_t HF_CFG_BUILD = HF_CFG_MINIMAL;
`else
  localparam hf_cfg_t HF_CFG_BUILD = HF_CFG_DEFAULT;
`endif

  // Host port opcodes and status
  typedef enum logic [2:0] {
    HF_OP_RD     = 3'd0,
    HF_OP_WR     = 3'd1,
    HF_OP_WR_PTL = 3'd2
  } hf_opcode_e;

  typedef enum logic [0:0] {
    HF_RSP_DATA = 1'b0,
    HF_RSP_CPL  = 1'b1
  } hf_rsp_kind_e;

  typedef enum logic [2:0] {
    HF_ST_OK         = 3'd0,
    HF_ST_DECODE_ERR = 3'd1,
    HF_ST_PERM_ERR   = 3'd2,
    HF_ST_TIMEOUT    = 3'd3,
    HF_ST_MEM_ERR    = 3'd4
  } hf_status_e;

  // Host port request and response
  typedef struct packed {
    hf_opcode_e                opcode;
    logic [HF_TAG_W-1:0]       tag;
    logic [HF_HOST_LINE_W-1:0] addr;
    logic [HF_MASK_W-1:0]      mask;
    logic                      poison;
    logic [HF_DATA_W-1:0]      data;
  } hf_host_req_t;

  typedef struct packed {
    hf_rsp_kind_e         kind;
    logic [HF_TAG_W-1:0]  tag;
    hf_status_e           status;
    logic                 poison;
    logic [HF_DATA_W-1:0] data;
  } hf_host_rsp_t;

  // Decoder window and per-block runtime settings
  typedef struct packed {
    logic                     valid;
    logic [HF_WIN_UNIT_W-1:0] base;
    logic [HF_WIN_UNIT_W-1:0] size;
    logic [1:0]               ways_log2;
    logic                     gran_4k;
    logic [HF_SUBCH_W-1:0]    first_subch;
    logic [HF_EXT_SLOT_W-1:0] local_base;
  } hf_window_t;

  // Error injection into the encoded line of matching writes
  typedef struct packed {
    logic                  en;
    logic                  once;
    logic [HF_SUBCH_W-1:0] subch;
    logic [HF_RANK_W-1:0]  rank;
    logic [HF_DEV_W-1:0]   dev;
    logic [HF_INJ_W-1:0]   pattern;
  } hf_inj_t;

  typedef struct packed {
    hf_window_t [HF_MAX_HOSTS-1:0][HF_WINDOWS-1:0] window;
    logic [HF_MAX_HOSTS-1:0][HF_QOS_W-1:0]         qos_class;
    logic [HF_QOS_CLASSES-1:0][HF_WEIGHT_W-1:0]    class_weight;
    logic [HF_RCTX_W:0]                            rd_ctx_cap;
    logic [HF_WCTX_W:0]                            wr_ctx_cap;
    logic [HF_TIMEOUT_W-1:0]                       timeout_prescale;
    logic [HF_TIMEOUT_W-1:0]                       timeout_ticks;
    logic [HF_MAX_HOSTS-1:0]                       port_rst_req;
    logic [HF_MAX_HOSTS-1:0]                       port_rst_drain;
    logic [HF_BUCKET_W-1:0]                        bucket_threshold;
    logic [HF_PERIOD_W-1:0]                        leak_period;
    logic                                          scrub_en;
    logic [HF_PERIOD_W-1:0]                        scrub_interval;
    logic                                          spare_en;
    logic [HF_RANK_LINE_W-1:0]                     spare_limit;
    logic [HF_SPARE_RETRY_W-1:0]                   spare_retry;
    // Restart of stopped sparing passes, high for one cycle after its commit
    logic                                          spare_restart;
    logic [HF_PERIOD_W-1:0]                        release_timeout;
    hf_inj_t                                       inj;
    logic                                          msi_en;
    logic [HF_MSI_DATA_W-1:0]                      msi_data;
  } hf_rt_cfg_t;

  // Line layout chosen at issue
  typedef enum logic [1:0] {
    HF_LAYOUT_NORMAL   = 2'd0,
    HF_LAYOUT_DEGRADED = 2'd1,
    HF_LAYOUT_SPARED   = 2'd2
  } hf_layout_mode_e;

  typedef struct packed {
    hf_layout_mode_e     mode;
    logic [HF_DEV_W-1:0] dev;
  } hf_layout_t;

  // Sparing window of a rank: one published bit per line in flight, indexed by the low bits
  // of the line. A build uses the low SpareInFlight bits.
  localparam int unsigned HF_SPARE_WINDOW_W = 16;

  // Failed-device and sparing state of one rank
  typedef struct packed {
    logic                         failed;
    logic [HF_DEV_W-1:0]          dev;
    logic                         spared;
    logic [HF_RANK_LINE_W-1:0]    watermark;
    logic [HF_SPARE_WINDOW_W-1:0] window;
  } hf_rank_state_t;

  // Request in the host pipeline
  typedef struct packed {
    hf_opcode_e                opcode;
    logic [HF_TAG_W-1:0]       tag;
    logic [HF_GEN_W-1:0]       gen;
    logic [HF_HOST_LINE_W-1:0] addr;
    logic [HF_MASK_W-1:0]      mask;
    logic                      poison;
    logic [HF_DATA_W-1:0]      data;
    logic                      dec_err;
    logic [HF_SUBCH_W-1:0]     subch;
    logic [HF_SUB_LINE_W-1:0]  line;
    logic [1:0]                perm;
  } hf_pipe_t;

  // Permission copy encoding
  localparam logic [1:0] HF_PERM_NONE = 2'b00;
  localparam logic [1:0] HF_PERM_RO = 2'b01;
  localparam logic [1:0] HF_PERM_RW = 2'b11;
  localparam int unsigned HF_PERM_PER_WORD = 16;
  localparam int unsigned HF_PERM_WORD_W = 2 * HF_PERM_PER_WORD;
  localparam int unsigned HF_PERM_ADDR_W = HF_EXT_W - 4;

  // Error response formed before allocation
  typedef struct packed {
    logic [HF_TAG_W-1:0] tag;
    logic [HF_GEN_W-1:0] gen;
    hf_status_e          status;
  } hf_err_rsp_t;

  // Descriptor in a subchannel host queue
  typedef struct packed {
    hf_opcode_e               opcode;
    logic [HF_HOST_W-1:0]     host;
    logic [HF_TAG_W-1:0]      tag;
    logic [HF_GEN_W-1:0]      gen;
    logic [HF_ENTRY_W-1:0]    entry;
    logic [HF_SUB_LINE_W-1:0] line;
    logic                     poison;
  } hf_desc_t;

  // Read and write context records handed to the return path at issue
  typedef enum logic [1:0] {
    HF_KIND_HOST  = 2'd0,
    HF_KIND_RMW   = 2'd1,
    HF_KIND_SCRUB = 2'd2,
    HF_KIND_SPARE = 2'd3
  } hf_kind_e;

  typedef struct packed {
    hf_kind_e                 kind;
    logic                     demand;
    logic [HF_HOST_W-1:0]     host;
    logic [HF_TAG_W-1:0]      tag;
    logic [HF_GEN_W-1:0]      gen;
    logic [HF_ENTRY_W-1:0]    entry;
    logic [HF_WCTX_W-1:0]     wctx;
    logic                     poison;
    hf_layout_t               layout;
    logic [HF_SUB_LINE_W-1:0] line;
    logic [HF_KEY_ID_W-1:0]   key_id;
  } hf_rd_meta_t;

  typedef struct packed {
    hf_kind_e              kind;
    logic [HF_HOST_W-1:0]  host;
    logic [HF_TAG_W-1:0]   tag;
    logic [HF_GEN_W-1:0]   gen;
    logic [HF_ENTRY_W-1:0] entry;
  } hf_wr_meta_t;

  // Outcome of the fast check on a received line
  typedef enum logic [1:0] {
    HF_CHK_CLEAN   = 2'd0,
    HF_CHK_POISON  = 2'd1,
    HF_CHK_CORRECT = 2'd2,
    HF_CHK_AXI_ERR = 2'd3
  } hf_chk_e;

  // Line state when it leaves the return buffer
  typedef enum logic [1:0] {
    HF_LINE_CLEAN     = 2'd0,
    HF_LINE_CORRECTED = 2'd1,
    HF_LINE_POISON    = 2'd2,
    HF_LINE_UNCORR    = 2'd3
  } hf_line_st_e;

  // RMW work item from the return buffer
  typedef struct packed {
    hf_rd_meta_t          meta;
    hf_line_st_e          state;
    logic [HF_DATA_W-1:0] data;
  } hf_rmw_item_t;

  // Merged line written back under the line lock
  typedef struct packed {
    logic [HF_WCTX_W-1:0]   wctx;
    logic                   poison;
    logic [HF_KEY_ID_W-1:0] key_id;
    logic [HF_DATA_W-1:0]   data;
  } hf_wbk_t;

  // Response inside the block, before the host port
  typedef struct packed {
    hf_rsp_kind_e          kind;
    logic [HF_HOST_W-1:0]  host;
    logic [HF_TAG_W-1:0]   tag;
    logic [HF_GEN_W-1:0]   gen;
    logic [HF_ENTRY_W-1:0] entry;
    hf_status_e            status;
    logic                  poison;
    logic [HF_DATA_W-1:0]  data;
  } hf_int_rsp_t;

  // AXI4 channels
  typedef struct packed {
    logic [HF_AXI_ID_W-1:0]   id;
    logic [HF_AXI_ADDR_W-1:0] addr;
    logic [7:0]               len;
    logic [2:0]               size;
    logic [1:0]               burst;
  } hf_axi_ax_t;

  typedef struct packed {
    logic [HF_DATA_W-1:0]  data;
    logic [HF_MASK_W-1:0]  strb;
    logic [HF_CHECK_W-1:0] user;
    logic                  last;
  } hf_axi_w_t;

  typedef struct packed {
    logic [HF_AXI_ID_W-1:0] id;
    logic [1:0]             resp;
  } hf_axi_b_t;

  typedef struct packed {
    logic [HF_AXI_ID_W-1:0] id;
    logic [HF_DATA_W-1:0]   data;
    logic [HF_CHECK_W-1:0]  user;
    logic [1:0]             resp;
    logic                   last;
  } hf_axi_r_t;

  // Record of a line that needed correction, from a subchannel's corrector.
  // The subchannel is given by the port it arrives on.
  typedef struct packed {
    hf_kind_e                                kind;
    logic                                    demand;
    logic [HF_HOST_W-1:0]                    host;
    logic [HF_SUB_LINE_W-1:0]                line;
    logic                                    uncorr;
    logic                                    axi_err;
    logic [HF_DEVICES-1:0][HF_DEV_CNT_W-1:0] dev_count;
    logic                                    failed_only;
  } hf_corr_rec_t;

  // Background read issued by the scrubber or the sparing engine. A demand
  // scrub re-reads a line whose host read was already reported.
  typedef struct packed {
    hf_kind_e                 kind;
    logic                     demand;
    logic [HF_SUB_LINE_W-1:0] line;
  } hf_bg_req_t;

  // End of a background sequence, after its write-back B or when no
  // write-back was needed
  typedef struct packed {
    hf_kind_e                 kind;
    logic [HF_SUB_LINE_W-1:0] line;
    logic [HF_WCTX_W-1:0]     wctx;
    logic                     written;
    logic                     err;
  } hf_bg_done_t;

  // Sparing start for one rank
  typedef struct packed {
    logic [HF_SUBCH_W-1:0] subch;
    logic [HF_RANK_W-1:0]  rank;
    logic [HF_DEV_W-1:0]   dev;
  } hf_spare_req_t;

  // Extent commands and status
  typedef enum logic [1:0] {
    HF_EXT_ADD     = 2'd0,
    HF_EXT_SHARE   = 2'd1,
    HF_EXT_RELEASE = 2'd2
  } hf_ext_op_e;

  typedef struct packed {
    hf_ext_op_e              op;
    logic [HF_EXT_W-1:0]     ext;
    logic [HF_HOST_W-1:0]    owner;
    logic [HF_MAX_HOSTS-1:0] share;
    logic [HF_KEY_ID_W-1:0]  key_id;
  } hf_ext_cmd_t;

  // Reason in the info of a refused extent command
  localparam logic [2:0] HF_EXT_WHY_STATE = 3'd0;
  localparam logic [2:0] HF_EXT_WHY_KEY_INVALID = 3'd1;
  localparam logic [2:0] HF_EXT_WHY_KEY_OWNER = 3'd2;

  // Key commands, run on the extent manager's command path
  typedef enum logic [0:0] {
    HF_KEY_LOAD  = 1'b0,
    HF_KEY_ERASE = 1'b1
  } hf_key_op_e;

  typedef struct packed {
    hf_key_op_e             op;
    logic [HF_KEY_ID_W-1:0] id;
    logic [HF_HOST_W-1:0]   owner;
  } hf_key_cmd_t;

  // Reason of a key command's end, zero when it was carried out
  typedef enum logic [2:0] {
    HF_KEY_WHY_DONE   = 3'd0,
    HF_KEY_WHY_ZERO   = 3'd1,
    HF_KEY_WHY_IN_USE = 3'd2,
    HF_KEY_WHY_BUSY   = 3'd3,
    HF_KEY_WHY_OWNER  = 3'd4
  } hf_key_why_e;

  typedef struct packed {
    logic        busy;
    logic        done;
    logic        error;
    hf_key_why_e why;
  } hf_key_status_t;

  // Key ID state shown in the registers
  typedef struct packed {
    logic                        valid;
    logic [HF_HOST_W-1:0]        owner;
    logic [HF_KEY_EXT_CNT_W-1:0] extents;
  } hf_key_info_t;

  // Key copy written into every subchannel's key store. An erase writes zero keys.
  typedef struct packed {
    logic [HF_KEY_ID_W-1:0] id;
    logic [HF_AES_W-1:0]    k1;
    logic [HF_AES_W-1:0]    k2;
    logic [HF_AES_W-1:0]    dec_key;
  } hf_key_wr_t;

  // Key ID of one extent slot, written into its subchannel's key store
  typedef struct packed {
    logic [HF_EXT_SLOT_W-1:0] slot;
    logic [HF_KEY_ID_W-1:0]   id;
  } hf_ext_key_t;

  typedef struct packed {
    logic                    busy;
    logic                    done;
    logic                    error;
    logic                    timeout;
    logic [HF_MAX_HOSTS-1:0] holders;
  } hf_ext_status_t;

  // Firewall violation
  typedef struct packed {
    logic                     write;
    logic [HF_SUBCH_W-1:0]    subch;
    logic [HF_SUB_LINE_W-1:0] line;
  } hf_viol_t;

  // Event queue record
  typedef enum logic [3:0] {
    HF_EV_CORRECTED   = 4'd0,
    HF_EV_UNCORR      = 4'd1,
    HF_EV_RD_ERR      = 4'd2,
    HF_EV_WR_ERR      = 4'd3,
    HF_EV_FIREWALL    = 4'd4,
    HF_EV_DEV_FAILED  = 4'd5,
    HF_EV_DEV_REFUSED = 4'd6,
    HF_EV_SPARE_DONE  = 4'd7,
    HF_EV_SPARE_ERR   = 4'd8,
    HF_EV_EXT_DONE    = 4'd9,
    HF_EV_EXT_ERR     = 4'd10,
    HF_EV_EXT_TIMEOUT = 4'd11,
    HF_EV_POISON_FULL = 4'd12,
    HF_EV_SPARE_STOP  = 4'd13,
    HF_EV_KEY_CMD     = 4'd14,
    HF_EV_OVERFLOW    = 4'd15
  } hf_event_e;

  localparam int unsigned HF_EVENT_TYPES = 16;

  typedef struct packed {
    hf_event_e                  kind;
    logic [HF_SUBCH_W-1:0]      subch;
    logic [HF_RANK_W-1:0]       rank;
    logic [HF_DEV_W-1:0]        dev;
    logic [HF_MAX_HOSTS-1:0]    hosts;
    logic [HF_EVENT_INFO_W-1:0] info;
  } hf_event_t;

  // Default decoder map: host h owns slots h*128 to h*128+127 on every
  // subchannel, seen as one 256 GB window interleaved 8 ways at 4 KB.
  localparam int unsigned HF_DEFAULT_SLOT_W = 7;
  localparam int unsigned HF_DEFAULT_SLOTS = 1 << HF_DEFAULT_SLOT_W;

  function automatic hf_window_t hf_default_window(int unsigned host, int unsigned num_subch);
    hf_window_t window;
    window = '0;
    window.valid = 1'b1;
    window.base = '0;
    window.size = HF_WIN_UNIT_W'(HF_DEFAULT_SLOTS * num_subch);
    window.ways_log2   = (num_subch >= 8) ? 2'd3 : (num_subch >= 4) ? 2'd2 :
                         (num_subch >= 2) ? 2'd1 : 2'd0;
    window.gran_4k = 1'b1;
    window.first_subch = '0;
    window.local_base = HF_EXT_SLOT_W'(host * HF_DEFAULT_SLOTS);
    return window;
  endfunction

  function automatic hf_rt_cfg_t hf_default_rt_cfg(hf_cfg_t cfg);
    hf_rt_cfg_t rt;
    rt = '0;
    for (int unsigned host = 0; host < HF_MAX_HOSTS; host++) begin
      if (host < cfg.NumHosts) rt.window[host][0] = hf_default_window(host, cfg.NumSubch);
    end
    for (int unsigned cls = 0; cls < HF_QOS_CLASSES; cls++) begin
      rt.class_weight[cls] = HF_WEIGHT_W'(1 << cls);
    end
    rt.rd_ctx_cap       = (HF_RCTX_W + 1)'(cfg.RdCtxHostCap);
    rt.wr_ctx_cap       = (HF_WCTX_W + 1)'(cfg.WrCtxHostCap);
    rt.timeout_prescale = HF_TIMEOUT_W'(cfg.TimeoutPrescale);
    rt.timeout_ticks    = HF_TIMEOUT_W'(cfg.TimeoutTicks);
    rt.bucket_threshold = HF_BUCKET_W'(64);
    rt.leak_period      = HF_PERIOD_W'(4096);
    rt.scrub_en         = 1'b0;
    rt.scrub_interval   = HF_PERIOD_W'(65536);
    rt.spare_en         = 1'b1;
    rt.spare_limit      = '1;
    rt.spare_retry      = HF_SPARE_RETRY_W'(15);
    rt.release_timeout  = HF_PERIOD_W'(65536);
    rt.msi_en           = 1'b1;
    return rt;
  endfunction

  // Contexts every host can always take on a subchannel, a sixteenth of the
  // host part with eight hosts
  function automatic int unsigned hf_rd_ctx_host_keep(hf_cfg_t cfg);
    return (cfg.RdCtx - cfg.RdCtxRsv + cfg.NumHosts) / (2 * cfg.NumHosts);
  endfunction

  function automatic int unsigned hf_wr_ctx_host_keep(hf_cfg_t cfg);
    return (cfg.WrCtx - cfg.WrCtxRsv + cfg.NumHosts) / (2 * cfg.NumHosts);
  endfunction

  // Most contexts one host can hold on a subchannel
  // Beyond its kept contexts a host takes one only while it holds fewer than
  // half of the host part, rounded up, and never the contexts that the other
  // hosts keep.
  function automatic int unsigned hf_ctx_host_max(int unsigned host_part, int unsigned keep,
                                                  int unsigned hosts);
    int unsigned half;
    int unsigned rest;
    half = (host_part + 1) / 2;
    rest = host_part - (hosts - 1) * keep;
    return (half < keep) ? keep : (half < rest) ? half : rest;
  endfunction

  function automatic int unsigned hf_rd_ctx_host_max(hf_cfg_t cfg);
    return hf_ctx_host_max(cfg.RdCtx - cfg.RdCtxRsv, hf_rd_ctx_host_keep(cfg), cfg.NumHosts);
  endfunction

  function automatic int unsigned hf_wr_ctx_host_max(hf_cfg_t cfg);
    return hf_ctx_host_max(cfg.WrCtx - cfg.WrCtxRsv, hf_wr_ctx_host_keep(cfg), cfg.NumHosts);
  endfunction

  // Static partition: owner of an extent slot, or none
  function automatic logic [HF_HOST_W:0] hf_default_owner(hf_cfg_t cfg,
                                                          logic [HF_EXT_SLOT_W-1:0] slot);
    logic [HF_EXT_SLOT_W-HF_DEFAULT_SLOT_W-1:0] group;
    group = slot[HF_EXT_SLOT_W-1:HF_DEFAULT_SLOT_W];
    if (int'(group) < int'(cfg.NumHosts)) return {1'b1, HF_HOST_W'(group)};
    return '0;
  endfunction

endpackage
