// Read return buffer records

package hf_rdbuf_pkg;

  import hf_pkg::*;

  // Record travelling through the fast check
  typedef struct packed {
    logic [HF_RCTX_W-1:0] slot;
    hf_rd_meta_t          meta;
  } chk_meta_t;

  // Captured R beat on its way into the fast check
  typedef struct packed {
    chk_meta_t             meta;
    logic [HF_DATA_W-1:0]  data;
    logic [HF_CHECK_W-1:0] user;
    logic [1:0]            resp;
  } chk_in_t;

  // Checked line with its verdict
  typedef struct packed {
    chk_meta_t             meta;
    hf_chk_e               result;
    logic [HF_DATA_W-1:0]  data;
    logic [HF_CHECK_W-1:0] remainder;
  } chk_line_t;

  // Line handed to the corrector
  typedef struct packed {
    chk_meta_t             meta;
    logic [HF_DATA_W-1:0]  data;
    logic [HF_CHECK_W-1:0] remainder;
  } corr_in_t;

  // Decoded line from the corrector
  typedef struct packed {
    chk_meta_t                               meta;
    logic [HF_DATA_W-1:0]                    data;
    logic                                    uncorr;
    logic [HF_DEVICES-1:0][HF_DEV_CNT_W-1:0] dev_count;
    logic                                    failed_only;
  } corr_out_t;

  // Slot word: the record copy read with the line
  typedef struct packed {
    hf_rd_meta_t          meta;
    logic [HF_DATA_W-1:0] data;
  } slot_word_t;

  // Arrival order entry and its destination
  typedef struct packed {
    logic                 merge;
    logic [HF_HOST_W-1:0] host;
    logic [HF_RCTX_W-1:0] slot;
  } order_t;

  // Host completion, queued with all that its response needs
  typedef struct packed {
    logic [HF_TAG_W-1:0]   tag;
    logic [HF_GEN_W-1:0]   gen;
    logic [HF_ENTRY_W-1:0] entry;
    logic                  mem_err;
  } cpl_t;

endpackage
