// Synchronizer model in which a bit that changed at the latest source edge may be taken one cycle late.
module rsp_sync_level #(
    parameter int WIDTH  = 1,
    parameter int STAGES = 2
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] d,
    output logic [WIDTH-1:0] q
);

  logic [WIDTH-1:0] stage[STAGES];
  logic [WIDTH-1:0] late;  // the bit missed its edge and is taken at the next one
  logic [WIDTH-1:0] d_seen;
  realtime changed_at[WIDTH];
  int unsigned random_state;

  // Each instance draws from its own generator, seeded from +seed and its path.
  initial begin
    string path;
    int seed;
    path = $sformatf("%m");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    random_state = 32'h9E37_79B9 ^ seed;
    foreach (path[i]) random_state = random_state * 33 + path[i];
    if (random_state == 0) random_state = 1;
  end

  function automatic bit coin();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state[7];
  endfunction

  // Bits that changed at earlier source edges have settled by the capture edge,
  // since the crossing's delay is below a source period. Only the bits of the
  // latest change can be caught in transition, each one on its own.
  always @(d) begin
    for (int b = 0; b < WIDTH; b++) begin
      if (d[b] !== d_seen[b]) changed_at[b] = $realtime;
    end
    d_seen = d;
  end

  always @(posedge clk) begin
    realtime latest;
    latest = 0;
    for (int b = 0; b < WIDTH; b++) begin
      if (d[b] != stage[0][b] && !late[b] && changed_at[b] > latest) latest = changed_at[b];
    end
    if (!rst_n) begin
      for (int i = 0; i < STAGES; i++) stage[i] <= '0;
      late <= '0;
    end else begin
      for (int b = 0; b < WIDTH; b++) begin
        if (d[b] != stage[0][b] && !late[b] && changed_at[b] == latest && coin()) begin
          late[b] <= 1'b1;
        end else begin
          stage[0][b] <= d[b];
          late[b] <= 1'b0;
        end
      end
      for (int i = 1; i < STAGES; i++) stage[i] <= stage[i-1];
    end
  end

  assign q = stage[STAGES-1];

endmodule
