// Unit test of uvl_isol with one, two and three Q-channel ports
module tb_isol;
  bind uvl_isol uvl_isol_check #(.NUM_QPORTS(NUM_QPORTS)) u_isol_check (.*);

  logic        finished_1;
  logic        finished_2;
  logic        finished_3;
  int unsigned errors_1;
  int unsigned errors_2;
  int unsigned errors_3;

  tb_isol_env #(
      .NUM_QPORTS (1),
      .SEED_OFFSET(1)
  ) u_env_1 (
      .finished   (finished_1),
      .error_count(errors_1)
  );

  tb_isol_env #(
      .NUM_QPORTS (2),
      .SEED_OFFSET(2)
  ) u_env_2 (
      .finished   (finished_2),
      .error_count(errors_2)
  );

  tb_isol_env #(
      .NUM_QPORTS (3),
      .SEED_OFFSET(3)
  ) u_env_3 (
      .finished   (finished_3),
      .error_count(errors_3)
  );

  initial begin
    wait (finished_1 === 1'b1 && finished_2 === 1'b1 && finished_3 === 1'b1);
    if (errors_1 + errors_2 + errors_3 != 0) begin
      $display("FAIL: %0d errors", errors_1 + errors_2 + errors_3);
      $fatal(1);
    end
    $display("PASS");
    $finish;
  end

endmodule
