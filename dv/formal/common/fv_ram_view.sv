// Read-only view of a flop RAM's words for the proof invariants.
module fv_ram_view #(
    parameter int WIDTH = 64,
    parameter int WORDS = 1024
) (
    input  logic [WIDTH-1:0]            mem  [WORDS],
    output logic [WORDS-1:0][WIDTH-1:0] words
);

  // The front end reads no memory through a hierarchical name, so the bound view hands the
  // array over as a port and the harness names its packed copy.
  for (genvar i = 0; i < WORDS; i++) begin : g_word
    assign words[i] = mem[i];
  end

endmodule
