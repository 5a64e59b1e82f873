// mln_fpu against SoftFloat vectors, with random hold, kill, flush, reset and backpressure

module mln_fpu_tb;

  import mln_pkg::*;
  import mln_fpu_tb_pkg::*;

  logic clk = 1'b0;

  always #5 clk = !clk;

  mln_fpu_tb_if fpu_if (.clk(clk));

`ifdef MLN_FPU_TB_MOCK
  mln_fpu_tb_mock dut (
      .clk_i          (clk),
      .rst_ni         (fpu_if.rst_n),
      .hold_i         (fpu_if.hold),
      .flush_i        (fpu_if.flush),
      .div_flush_i    (fpu_if.div_flush),
      .kill_e1_i      (fpu_if.kill_e1),
      .kill_e2_i      (fpu_if.kill_e2),
      .pipe_valid_i   (fpu_if.pipe_valid),
      .pipe_req_i     (fpu_if.pipe_req),
      .pipe_valid_o   (fpu_if.pipe_rsp_valid),
      .pipe_rsp_o     (fpu_if.pipe_rsp),
      .div_valid_i    (fpu_if.div_valid),
      .div_ready_o    (fpu_if.div_ready),
      .div_req_i      (fpu_if.div_req),
      .div_rsp_valid_o(fpu_if.div_rsp_valid),
      .div_rsp_ready_i(fpu_if.div_rsp_ready),
      .div_rsp_o      (fpu_if.div_rsp)
  );
`else
  mln_fpu dut (
      .clk_i          (clk),
      .rst_ni         (fpu_if.rst_n),
      .hold_i         (fpu_if.hold),
      .flush_i        (fpu_if.flush),
      .div_flush_i    (fpu_if.div_flush),
      .kill_e1_i      (fpu_if.kill_e1),
      .kill_e2_i      (fpu_if.kill_e2),
      .pipe_valid_i   (fpu_if.pipe_valid),
      .pipe_req_i     (fpu_if.pipe_req),
      .pipe_valid_o   (fpu_if.pipe_rsp_valid),
      .pipe_rsp_o     (fpu_if.pipe_rsp),
      .div_valid_i    (fpu_if.div_valid),
      .div_ready_o    (fpu_if.div_ready),
      .div_req_i      (fpu_if.div_req),
      .div_rsp_valid_o(fpu_if.div_rsp_valid),
      .div_rsp_ready_i(fpu_if.div_rsp_ready),
      .div_rsp_o      (fpu_if.div_rsp)
  );
`endif

  initial begin
    fpu_env             env;
    string              vectors;
    string              report_path;
    static string       name = "fpu";
    static int unsigned limit = 0;
    static int unsigned reset_count = 3;
    static int          report_file = 0;

    if (!$value$plusargs("vectors=%s", vectors)) begin
      $display("mln_fpu_tb: error: no +vectors= file given");
      $display("mln_fpu_tb: FAIL no vectors");
      $fatal(1);
    end
    void'($value$plusargs("name=%s", name));
    void'($value$plusargs("limit=%d", limit));
    void'($value$plusargs("resets=%d", reset_count));
    if ($value$plusargs("report=%s", report_path)) report_file = $fopen(report_path, "w");

    env = new(fpu_if, name, limit, report_file);
    void'($value$plusargs("trace_from=%d", env.monitor.trace_from));
    void'($value$plusargs("trace_to=%d", env.monitor.trace_to));
    env.run(vectors, reset_count);
    if (report_file != 0) $fclose(report_file);
    if (env.scoreboard.errors != 0) $fatal(1);
    $finish;
  end

endmodule
