// =============================================================================
// pmt_pick.sv : two-way select with both select polarities
// =============================================================================

// The select arrives in both polarities and this module is mapped on its own,
// so every bit becomes one AO22 gate. Inside a larger module abc builds the
// same select from an AND2 and an AO21, which puts two gates after the select.
module pmt_pick #(
    parameter int WIDTH = 1
) (
    input  logic             select,
    input  logic             select_n,
    input  logic [WIDTH-1:0] chosen,
    input  logic [WIDTH-1:0] other,
    output logic [WIDTH-1:0] result
);

  assign result = ({WIDTH{select}} & chosen) | ({WIDTH{select_n}} & other);

endmodule
