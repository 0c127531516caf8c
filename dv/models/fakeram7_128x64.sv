// Simulation model of the ASAP7 one-port RAM macro fakeram7_128x64 (128 words of 64 bits), the
// project's own, for Verilator, slang and Icarus; synthesis, elaboration and the layout use the
// macro's Liberty view (a black box) instead.
// Function : at a rising clk edge with ce_in high: we_in high writes wd_in into word addr_in
//            (whole word, no mask); we_in low reads word addr_in into rd_out. rd_out holds its
//            value between reads; a write leaves it unchanged. ce_in low: no access.
// Latency  : read data in rd_out from the edge of the read (the cycle after the read request).
// X-free   : the model never produces X of its own: every word and rd_out start at the fill
//            value FILL, so a read of a word never written returns FILL, not X, and is reported
//            as an error (a user must clear its RAM before it reads it); an address, enable or
//            write data that is X at an access is reported too (4-state simulators). Edges in
//            the initialization time step are ignored (random initial values of the user's
//            flops before the power-on reset reaches them).
// Handshake: none; one access a cycle.
module fakeram7_128x64 #(
    parameter logic [63:0] FILL = 64'hA5A5_5A5A_A5A5_5A5A  // initial contents and read data
) (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 6:0] addr_in,
    input  logic [63:0] wd_in,
    output logic [63:0] rd_out
);

  // Contents
  logic [ 63:0] mem     [128];

  // Word w has been written since time 0; read data register
  logic [127:0] written;
  logic [ 63:0] rd_q;

  initial begin
    for (int w = 0; w < 128; w++) mem[w] = FILL;
    written = '0;
    rd_q    = FILL;
  end

  // The initialization time step is not checked and changes nothing, as the assertion macros
  // skip it: flops of the user still hold their random initial values there, before the
  // power-on reset reaches them, so an edge at time 0 can show a random access.
  always @(posedge clk) begin
    if ($time == 0) begin
      // initialization time step
    end else if (ce_in === 1'b1) begin
      if ((^{we_in, addr_in}) === 1'bx) begin
        $error("fakeram7_128x64: unknown write enable or address at an access in %m");
      end else if (we_in) begin
        if ((^wd_in) === 1'bx) $error("fakeram7_128x64: unknown write data in %m");
        mem[addr_in]     <= wd_in;
        written[addr_in] <= 1'b1;
      end else begin
        if (!written[addr_in]) begin
          $error("fakeram7_128x64: read of word %0d, never written, in %m", addr_in);
        end
        rd_q <= mem[addr_in];
      end
    end else if (ce_in !== 1'b0) begin
      $error("fakeram7_128x64: unknown chip enable in %m");
    end
  end

  assign rd_out = rd_q;

endmodule
