// Testbench model of the two-flop synchronizer with the capture window of the
// specification's pin timing: each input change is taken at the first clock edge
// or, at random per bit, one edge later (a first rank that went metastable and
// resolved to the old level). Simulation only; a build takes it in place of the RTL one.
// The model keeps the RTL synchronizer's module name so that it can take its place.
/* verilator lint_off DECLFILENAME */
module sync_2ff #(
    parameter int unsigned             WIDTH       = 1,
    parameter logic        [WIDTH-1:0] RESET_VALUE = '0,
    // Seed of the late captures, unless the plusarg sync_window_seed or the
    // simulator's seed plusarg gives one.
    parameter int unsigned             SEED        = 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] async_in,
    output logic [WIDTH-1:0] sync_out
);

  // A maximal-length 32-bit Galois LFSR (x^32 + x^22 + x^2 + x + 1) steps every
  // clock out of reset; bit i of the input reads tap (TAP_STEP * i + TAP_OFFSET) mod 32.
  localparam logic [31:0] LFSR_TAPS = 32'h8020_0003;
  localparam int unsigned TAP_STEP = 11;
  localparam int unsigned TAP_OFFSET = 5;
  // Seed mixing, so that synchronizers of different widths draw different captures.
  localparam logic [31:0] SEED_MULT = 32'h9E37_79B1;
  localparam logic [31:0] WIDTH_MULT = 32'h85EB_CA6B;

  logic [31:0] lfsr_init;
  logic [31:0] lfsr_q;
  logic [31:0] lfsr_next;
  logic [WIDTH-1:0] meta_q;
  logic [WIDTH-1:0] sync_q;
  // The bit's change was held back at the last edge: the next edge takes it.
  logic [WIDTH-1:0] late_q;
  logic [WIDTH-1:0] hold_back;

  initial begin
    int unsigned seed;
    seed = SEED;
    if (!$value$plusargs("sync_window_seed=%d", seed)) begin
      void'($value$plusargs("verilator+seed+%d", seed));
    end
    lfsr_init = (seed * SEED_MULT) ^ (WIDTH * WIDTH_MULT) ^ 32'h1;
    if (lfsr_init == '0) begin
      lfsr_init = 32'h1;
    end
  end

  assign lfsr_next = lfsr_q[0] ? ((lfsr_q >> 1) ^ LFSR_TAPS) : (lfsr_q >> 1);

  always_comb begin
    for (int i = 0; i < WIDTH; i++) begin
      hold_back[i] = (async_in[i] != meta_q[i]) && !late_q[i] && lfsr_q[(TAP_STEP*i+TAP_OFFSET)%32];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      meta_q <= RESET_VALUE;
      sync_q <= RESET_VALUE;
      late_q <= '0;
      lfsr_q <= lfsr_init;
    end else begin
      for (int i = 0; i < WIDTH; i++) begin
        if (!hold_back[i]) begin
          meta_q[i] <= async_in[i];
        end
      end
      late_q <= hold_back;
      sync_q <= meta_q;
      lfsr_q <= lfsr_next;
    end
  end

  assign sync_out = sync_q;

endmodule
/* verilator lint_on DECLFILENAME */
