// Engine states and jobs of the D-cache fill engine
package lod_lsu_fill_pkg;

  typedef enum logic [2:0] {
    ENG_IDLE,
    ENG_READ,          // tags and one data row of set_q are read
    ENG_DECIDE,        // read data present
    ENG_EVICT,         // victim rows read for the writeback buffer
    ENG_EVICT_LAST,
    ENG_WRITE_LINE,    // refill rows written to both copies
    ENG_ATOMIC_WRITE,  // atomic result written to both copies
    ENG_CLEAN_WAIT     // clean waits for the last write response
  } engine_state_e;

  typedef enum logic [2:0] {
    JOB_REFILL,
    JOB_PROBE,
    JOB_WALK,
    JOB_LOOKUP,
    JOB_DRAIN,
    JOB_CLEAN_ALL,
    JOB_CLEAN_LINE
  } job_e;

endpackage
