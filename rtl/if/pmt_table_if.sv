// =============================================================================
// pmt_table_if.sv : delay-table loading from the register block
// =============================================================================

interface pmt_table_if;
  // Word writes into the inactive bank
  logic        write_valid;
  logic        write_bank;
  logic [15:0] write_address;
  logic [31:0] write_data;

  // Bank selected by the committed configuration
  logic        active_bank;

  // Status back to the register block
  logic        bank_busy;
  logic        load_error;
  logic [31:0] plan_cost;

  modport loader(
      output write_valid, write_bank, write_address, write_data, active_bank,
      input bank_busy, load_error, plan_cost
  );
  modport holder(
      input write_valid, write_bank, write_address, write_data, active_bank,
      output bank_busy, load_error, plan_cost
  );
endinterface
