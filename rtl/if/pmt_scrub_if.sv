// =============================================================================
// pmt_scrub_if.sv : scrub pacing and ECC event reports
// =============================================================================

interface pmt_scrub_if;
  // One scrub step per tick in every ECC RAM of the unit
  logic tick;

  // Single-bit corrections and double-bit detections seen by the unit
  logic corrected;
  logic uncorrectable;

  modport requester(output tick, input corrected, uncorrectable);
  modport responder(input tick, output corrected, uncorrectable);
endinterface
