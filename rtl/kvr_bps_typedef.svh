// -----------------------------------------------------------------------------
// kvr_bps_typedef.svh : Kinvara-BPS unit request and response types
// -----------------------------------------------------------------------------

`ifndef KVR_BPS_TYPEDEF_SVH
`define KVR_BPS_TYPEDEF_SVH

// Declares every configuration-dependent type in the calling scope. The top
// and each unit testbench call it once with their kvr_bps_cfg_t parameter and
// pass the types to the units as type parameters.
`define KVR_BPS_TYPEDEF_ALL(Cfg)                                               \
  typedef logic signed [Cfg.SampleWidth-1:0] kvr_bps_sample_t;                 \
                                                                               \
  typedef struct packed {                                                      \
    kvr_bps_sample_t yq;                                                       \
    kvr_bps_sample_t yi;                                                       \
    kvr_bps_sample_t xq;                                                       \
    kvr_bps_sample_t xi;                                                       \
  } kvr_bps_sym_t;                                                             \
                                                                               \
  typedef struct packed {                                                      \
    logic                                emit;                                 \
    logic                                start;                                \
    logic                                last;                                 \
    logic                                pilot;                                \
    logic [kvr_bps_pkg::QuadWidth-1:0]   quad_x;                               \
    logic [kvr_bps_pkg::QuadWidth-1:0]   quad_y;                               \
    logic [kvr_bps_pkg::IndexWidth-1:0]  index;                                \
    logic [kvr_bps_pkg::JumpWidth-1:0]   jump;                                 \
  } kvr_bps_ctl_t;                                                             \
                                                                               \
  typedef struct packed {                                                      \
    logic                                sym_valid;                            \
    logic                                first;                                \
    logic                                retire;                               \
    logic [kvr_bps_pkg::HalfWidth-1:0]   half_window;                          \
    kvr_bps_ctl_t                        ctl;                                  \
  } kvr_bps_slot_ctl_t;                                                        \
                                                                               \
  typedef struct packed {                                                      \
    logic                                valid;                                \
    kvr_bps_sym_t                        sym;                                  \
    kvr_bps_slot_ctl_t                   slot;                                 \
  } kvr_bps_slot_t;                                                            \
                                                                               \
  typedef logic [Cfg.PhasesPerCycle-1:0][Cfg.DistWidth-1:0] kvr_bps_dists_t;   \
                                                                               \
  typedef struct packed {                                                      \
    logic                                valid;                                \
    logic [kvr_bps_pkg::cycle_w(Cfg)-1:0] cycle;                               \
    kvr_bps_slot_ctl_t                   slot;                                 \
    kvr_bps_dists_t                      dist_x;                               \
    kvr_bps_dists_t                      dist_y;                               \
  } kvr_bps_dist_t;                                                            \
                                                                               \
  typedef struct packed {                                                      \
    logic                                valid;                                \
    logic [kvr_bps_pkg::phase_w(Cfg)-1:0] test_x;                              \
    logic [kvr_bps_pkg::phase_w(Cfg)-1:0] test_y;                              \
    kvr_bps_ctl_t                        ctl;                                  \
  } kvr_bps_est_t;                                                             \
                                                                               \
  typedef struct packed {                                                      \
    logic                                valid;                                \
    logic [kvr_bps_pkg::turn_w(Cfg)-1:0] phase_x;                              \
    logic [kvr_bps_pkg::turn_w(Cfg)-1:0] phase_y;                              \
    logic                                jump_x;                               \
    logic                                jump_y;                               \
    kvr_bps_ctl_t                        ctl;                                  \
  } kvr_bps_phase_t;                                                           \
                                                                               \
  typedef struct packed {                                                      \
    kvr_bps_sym_t                        sym;                                  \
    logic [kvr_bps_pkg::LevelWidth-1:0]  level_xi;                             \
    logic [kvr_bps_pkg::LevelWidth-1:0]  level_xq;                             \
    logic [kvr_bps_pkg::LevelWidth-1:0]  level_yi;                             \
    logic [kvr_bps_pkg::LevelWidth-1:0]  level_yq;                             \
    logic [kvr_bps_pkg::turn_w(Cfg)-1:0] phase_x;                              \
    logic [kvr_bps_pkg::turn_w(Cfg)-1:0] phase_y;                              \
    logic                                start;                                \
    logic                                last;                                 \
    logic                                pilot;                                \
    logic                                jump_x;                               \
    logic                                jump_y;                               \
    logic                                slip_x;                               \
    logic                                slip_y;                               \
  } kvr_bps_beat_t;

`endif
