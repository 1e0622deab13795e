// First-error stop
module tb_stop_on_error (
    input logic  i_failed,
    input string i_name = ""
);

  // Read +stop_on_error
  // Only the mutant runner passes it, because one failed check already kills a mutant.
  bit enabled;

  initial enabled = $test$plusargs("stop_on_error");

  // End the run at the first error
  always @(i_failed) begin
    if (enabled && i_failed) begin
      if (i_name == "") $display("TEST FAILED: stopped at the first error (+stop_on_error)");
      else $display("TEST FAILED: stopped at the first error in %s (+stop_on_error)", i_name);
      $finish;
    end
  end

endmodule
