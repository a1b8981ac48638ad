// =============================================================================
// pmt_scrub_if.sv : scrub pacing and ECC event reports
// =============================================================================

interface pmt_scrub_if;
  import pmt_pkg::*;

  // One scrub step per tick in every ECC RAM of the unit
  logic tick;

  // Single-bit corrections and double-bit detections of one cycle, summed
  // over the RAMs of the unit
  scrub_count_t corrected;
  scrub_count_t uncorrectable;

  modport requester(output tick, input corrected, uncorrectable);
  modport responder(input tick, output corrected, uncorrectable);
endinterface
