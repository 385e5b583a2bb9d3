// -----------------------------------------------------------------------------
// kvr_sched_fv_cfg.svh : configuration of the scheduler proofs
// -----------------------------------------------------------------------------

`ifndef KVR_SCHED_FV_CFG_SVH
`define KVR_SCHED_FV_CFG_SVH

// Four columns, two layers and degree 4 at ZMax 16
`define KVR_SCHED_FV_CFG '{                                                    \
    ZMax: 16,                                                                  \
    AppWidth: 8,                                                               \
    WeightWidth: 6,                                                            \
    LlrWidth: 6,                                                               \
    MagWidth: 5,                                                               \
    OffsetWidth: 3,                                                            \
    MaxLayers: 2,                                                              \
    MaxCols: 4,                                                                \
    MaxDegree: 4,                                                              \
    MaxEdges: 16,                                                              \
    MaxIter: 32,                                                               \
    Profiles: 8,                                                               \
    QueueDepth: 8                                                              \
}

`endif
