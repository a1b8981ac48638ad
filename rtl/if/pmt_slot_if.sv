// =============================================================================
// pmt_slot_if.sv : released spectrum slots and pool buffer access
// =============================================================================

interface pmt_slot_if;
  import pmt_pkg::*;

  // Slot tokens in sequence order per beam
  logic                                     valid;
  logic                                     ready;
  slot_token_t                              token;

  // Buffer word read, answered a fixed latency later
  logic                                     read_valid;
  buffer_t                                  read_buffer;
  logic        [$clog2(NUM_CHANNELS/8)-1:0] read_word;
  logic                                     read_data_valid;
  logic        [                      63:0] read_data;
  logic                                     read_error;

  // Buffer return once the spectrum has been read
  logic                                     free_valid;
  buffer_t                                  free_buffer;

  modport source(
      output valid, token, read_data_valid, read_data, read_error,
      input ready, read_valid, read_buffer, read_word, free_valid, free_buffer
  );
  modport sink(
      input valid, token, read_data_valid, read_data, read_error,
      output ready, read_valid, read_buffer, read_word, free_valid, free_buffer
  );
endinterface
