// Record arbiter: one header or end record per cycle from the classifiers or the step converter.
module rsp_fwd_arb
  import rsp_pkg::*;
  import rsp_fwd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [NUM_PORTS-1:0] hdr_valid,
    input hdr_rec_t hdr_rec[NUM_PORTS],
    output logic [NUM_PORTS-1:0] hdr_ready,
    input logic [NUM_PORTS-1:0] end_valid,
    input end_rec_t end_rec[NUM_PORTS],
    output logic [NUM_PORTS-1:0] end_ready,
    input logic [NUM_PORTS-1:0] end_hold,  // the port's previous end-time decision is open
    input logic rel_valid,
    input end_rec_t rel_fin,
    input frame_t rel_ctx,
    input logic rel_convert,
    output logic rel_ready,
    output logic out_valid,
    input logic out_ready,
    output rec_t out_rec
);

  logic [NUM_PORTS-1:0] open;  // header taken, end record awaited

  logic [NUM_PORTS-1:0] eligible;
  logic [NUM_PORTS-1:0] select;
  logic                 rel_eligible;

  // A port's end record is taken only after its header record, even when the
  // classifier presents both at once or the next header early.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      eligible[p] = open[p] ? end_valid[p] && !end_hold[p] : hdr_valid[p];
    end
    rel_eligible = rel_valid;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (rel_fin.port == port_t'(p) && end_hold[p]) begin
        rel_eligible = 1'b0;
      end
    end
  end

  // Lower port first, so copies of one frame reaching A and B in the same
  // cycle meet the duplicate table in a fixed order.
  always_comb begin
    select = '0;
    for (int p = NUM_PORTS - 1; p >= 0; p--) begin
      if (eligible[p]) begin
        select = port_mask_t'(1) << p;
      end
    end
  end

  // Released Syncs come after every port.
  assign out_valid = |eligible || rel_eligible;
  assign rel_ready = out_ready && !(|eligible) && rel_eligible;

  always_comb begin
    out_rec = '0;
    if (!(|eligible)) begin
      out_rec.last     = 1'b1;
      out_rec.released = 1'b1;
      out_rec.convert  = rel_convert;
      out_rec.fin      = rel_fin;
      out_rec.ctx      = rel_ctx;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (select[p]) begin
        out_rec.last = open[p];
        out_rec.hdr  = hdr_rec[p];
        out_rec.fin  = end_rec[p];
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      hdr_ready[p] = out_ready && select[p] && !open[p];
      end_ready[p] = out_ready && select[p] && open[p];
    end
  end

  // OPEN FRAMES
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (hdr_ready[p] && hdr_valid[p]) begin
          open[p] <= 1'b1;
        end else if (end_ready[p] && end_valid[p]) begin
          open[p] <= 1'b0;
        end
      end
    end
  end

endmodule
