// Layout build configuration

package hf_pnr_pkg;
  import hf_pkg::*;

  // Cut the shipped build to two hosts and two subchannels
  // The context counts stay at full size because hf_rdbuf numbers its
  // contexts with the full HF_RCTX_W and HF_WCTX_W. The ingress depth and the
  // poison list keep their shipped sizes, because at 4 and 32 entries they
  // fall under the RAM wrapper's flop limit and leave their macros.
  function automatic hf_cfg_t hf_pnr_cfg();
    hf_cfg_t cfg;
    cfg               = HF_CFG_BUILD;
    cfg.NumHosts      = 2;
    cfg.NumSubch      = 2;
    cfg.RspCreditMax  = 8;
    cfg.ErrRspDepth   = 2;
    cfg.TrkEntries    = 128;
    cfg.TrkBanks      = 2;
    cfg.TrkReserved   = 8;
    cfg.TrkHostMax    = 64;
    cfg.HostQDepth    = 4;
    cfg.PendingDepth  = 2;
    cfg.EventDepth    = 16;
    cfg.SpareInFlight = 2;
    return cfg;
  endfunction

  localparam hf_cfg_t HF_PNR_CFG = hf_pnr_cfg();
endpackage
