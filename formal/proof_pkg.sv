// Slice configuration of the whole-slice proofs.
package proof_pkg;
  import cb_pkg::*;

  function automatic cb_cfg_t slice_cfg(int unsigned clusters);
    cb_cfg_t cfg;
    cfg = CbCfgReduced;
    cfg.Clusters = clusters;
    cfg.LinesPerCluster = 2;
    cfg.TagSets = 4;
    cfg.BaseWays = 1;
    cfg.ReserveWays = 1;
    cfg.TagBanks = 2;
    cfg.NumMshr = 2;
    cfg.MshrTargets = 2;
    cfg.NumWb = 2;
    cfg.RobEntries = 4;
    cfg.PartQueueDepth = 2;
    cfg.IngressDepth = 2;
    cfg.WdataSlots = 2;
    cfg.RetQueueDepth = 2;
    cfg.RandFifoBlocks = 1;
    return cfg;
  endfunction

endpackage
