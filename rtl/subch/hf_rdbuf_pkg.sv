// Read return buffer records

package hf_rdbuf_pkg;

  import hf_pkg::*;

  // Record travelling through the fast check
  typedef struct packed {
    logic [HF_RCTX_W-1:0] slot;
    hf_rd_meta_t          meta;
  } chk_meta_t;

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

  typedef struct packed {
    logic [HF_WCTX_W-1:0] wctx;
    logic                 mem_err;
  } cpl_t;

endpackage
