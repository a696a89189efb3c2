// Widths and records of the look-ahead datapath.
package hsd_lookahead_pkg;

  import hsd_pkg::*;

  // LATENCIES
  localparam int unsigned LA_PRE_LATENCY = 14;  // RE and record in, bundle out
  localparam int unsigned LA_CHAIN_LATENCY = 24;  // bundle, G and order in, path out

  // WIDTHS
  localparam int unsigned LA_Z_W = 50;  // z_l 2^sh, full scale 2^48
  localparam int unsigned LA_PRIOR_W = 45;  // g_l m_l
  localparam int unsigned LA_DIAG_W = 41;  // G_ll + g_l
  localparam int unsigned LA_WEIGHT_W = 40;  // g_l

  typedef logic signed [LA_Z_W-1:0] la_z_part_t;
  typedef logic signed [LA_PRIOR_W-1:0] la_prior_part_t;

  typedef struct packed {
    la_z_part_t im;
    la_z_part_t re;
  } la_z_t;

  typedef struct packed {
    la_prior_part_t im;
    la_prior_part_t re;
  } la_prior_t;

  // Intake results of one soft RE in layer order, waiting for its group's
  // order. Bits are indexed by layer, bit l*Qm+q.
  typedef struct packed {
    logic [SEQ_W-1:0] seq;
    logic [2:0] layers;
    logic [3:0] qm;
    la_z_t [MAX_LAYERS-1:0] z;  // z_l 2^sh
    la_prior_t [MAX_LAYERS-1:0] prior;  // g_l m_l
    logic [MAX_LAYERS-1:0][LA_DIAG_W-1:0] diag;  // G_ll + g_l
    cost_t [MAX_BITS-1:0] cost;  // a_b, metric units
    logic [MAX_BITS-1:0] prefer;  // p_b
  } la_bundle_t;

endpackage
