// Mutant cycle watchdog

module mutant_watchdog (
    input logic clk_i
);

  longint unsigned cycles;
  longint unsigned limit;

  initial begin
    cycles = 0;
    limit  = 0;
    void'($value$plusargs("mutant_cycles=%d", limit));
  end

  // Stop a mutant that never finishes
  always @(posedge clk_i) begin
    cycles <= cycles + 1;
    if (limit != 0 && cycles >= limit) begin
      $display("mutant watchdog: no finish after %0d cycles", cycles);
      $fatal(1, "mutant watchdog");
    end
  end

  final $display("mutant watchdog: %0d cycles", cycles);

endmodule
