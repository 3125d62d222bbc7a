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
    cfg.FrontBufDepth = 4;  // the stand-in cipher's loop is short
    return cfg;
  endfunction

  // Set index of a line in one skew, as the cipher stand-in computes it. Any
  // key gives a set mapping, so the solver chooses where lines meet.
  function automatic set_t fold_index(key_t key, line_addr_t line, int unsigned skew,
                                      int unsigned sets);
    set_t folded;
    folded = key[SetW*skew+:SetW];
    for (int unsigned bit_index = 0; bit_index < LineAddrW; bit_index += SetW) begin
      folded ^= SetW'(line >> bit_index) ^ SetW'(line >> (bit_index + skew + 1));
    end
    return folded & SetW'(sets - 1);
  endfunction

endpackage
