// Types shared by the units of the recovery sequencer.
package sgn_rec_pkg;
  import sgn_pkg::*;

  // Request kinds, numbered in the order they are taken.
  localparam int NUM_KINDS = 4;

  typedef enum logic [1:0] {
    KIND_INDEX = 2'd0,
    KIND_RECENTER = 2'd1,
    KIND_REQUEUE = 2'd2,
    KIND_PARTNER = 2'd3
  } rec_kind_e;

  // A request as it is raised and as it is taken.
  typedef struct packed {
    rec_kind_e kind;
    logic [CH_W-1:0] ch;
    logic [TAG_W-1:0] tag;  // tag of the report that raised it
    logic [EPOCH_W-1:0] epoch;  // epoch of that report, index correction and re-center
    logic [SEC_W-1:0] sec_idx;  // index correction
    logic retard;  // re-center towards later code
    logic no_path;  // a requeue that drops the channel
  } rec_req_t;

endpackage
