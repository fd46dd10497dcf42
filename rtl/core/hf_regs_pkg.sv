// Register block write strobes

package hf_regs_pkg;

  // Flat register writes
  typedef struct packed {
    logic commit;
    logic class_weight;
    logic ctx_cap;
    logic timeout_prescale;
    logic timeout_ticks;
    logic bucket_threshold;
    logic leak_period;
    logic scrub_ctrl;
    logic scrub_interval;
    logic spare_ctrl;
    logic spare_limit;
    logic spare_retry;
    logic release_timeout;
    logic msi_ctrl;
    logic msi_data;
    logic inj_ctrl;
    logic inj_pattern_lo;
    logic inj_pattern_hi;
    logic ext_target;
    logic ext_owner;
    logic ext_cmd;
    logic evq_pop;
  } flat_sel_t;

  // Array register writes
  typedef enum logic [1:0] {
    WinBase,
    WinSize,
    WinCtrl,
    WinNone
  } win_reg_e;

endpackage
