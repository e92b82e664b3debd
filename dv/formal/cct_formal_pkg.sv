// Configuration of the unit proofs, which run at fewer towers per row than either build.
package cct_formal_pkg;
  import cct_pkg::*;

  function automatic cct_cfg_t unit_cfg(int unsigned num_eta,
                                        int unsigned queue_depth = QueueDepth);
    cct_cfg_t cfg;
    cfg.num_phi     = NumPhi;
    cfg.num_eta     = num_eta;
    cfg.num_lanes   = num_eta / TowersPerLane;
    cfg.slot_cycles = SlotCycles;
    cfg.skew_max    = SkewMax;
    cfg.max_seeds   = MaxSeeds;
    cfg.queue_depth = queue_depth;
    cfg.pop_budget  = PopBudget;
    cfg.latency     = Latency;
    return cfg;
  endfunction

endpackage
