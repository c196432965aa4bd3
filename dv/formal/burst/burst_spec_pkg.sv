// =============================================================================
// burst_spec_pkg.sv : burst mode cycle counts of the specification
// =============================================================================

package burst_spec_pkg;

  // Both builds, as the interface specification gives them. The late
  // switch bound is derived in the proof README.
`ifdef ERU_REDUCED
  localparam int SPEC_ROWS = 8;
  localparam int SPEC_PATTERNS = 16;
  localparam int SPEC_DRAIN = 36;
  localparam int SPEC_PREFETCH = 10;
  localparam int SPEC_PROFILE_LOAD = 18;
  localparam int SPEC_PROFILE_SAVE = 9;
  localparam int SPEC_FIT_SWAP = 31;
  localparam int SPEC_FIT = 69;
  localparam int SPEC_LATE = 62;
`else
  localparam int SPEC_ROWS = 32;
  localparam int SPEC_PATTERNS = 64;
  localparam int SPEC_DRAIN = 40;
  localparam int SPEC_PREFETCH = 34;
  localparam int SPEC_PROFILE_LOAD = 66;
  localparam int SPEC_PROFILE_SAVE = 33;
  localparam int SPEC_FIT_SWAP = 79;
  localparam int SPEC_FIT = 121;
  localparam int SPEC_LATE = 138;
`endif

  localparam int SPEC_SWITCH = SPEC_DRAIN + 2;
  localparam int SPEC_SAVE = SPEC_ROWS;
  localparam int SPEC_PROFILE_SET = 2;
  localparam int SPEC_FIT_FIRST = 16;
  localparam int SPEC_COPY = SPEC_DRAIN + 1;

  // A LOAD reads row i in h + 1 + 2i, so it holds the port to h + 2 ROWS - 1.
  localparam int SPEC_LOAD_PORT = 2 * SPEC_ROWS - 1;

  // A ready switch waits out a drain or a host LOAD, whichever is longer.
  localparam int SPEC_WAIT = (SPEC_COPY > SPEC_PROFILE_LOAD - 1) ? SPEC_COPY : SPEC_PROFILE_LOAD - 1;

endpackage
