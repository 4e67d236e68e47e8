`timescale 1ps / 1ps

module tb_access_first;

  import clb_pkg::*;
  import sim_errors_pkg::*;

  int unsigned requester_period = 2000;
  int unsigned engine_period = 20000;
  int unsigned resets = 200;
  int unsigned errors = 0;
  longint      worst = 0;

  logic        pclk = 1'b0;
  logic        bist_clk = 1'b0;
  logic        presetn = 1'b0;
  logic        bist_rst_n = 1'b0;
  logic        synchronized_rst_n;
  logic        requester_rst_n;
  bit          test_logic_reset;
  logic        engine_rst_n;

  logic        start;
  access_req_t start_payload;
  logic        pending;
  logic        engine_in_reset;
  logic        done;
  access_rsp_t done_rsp;
  logic        engine_req;
  access_req_t engine_payload;
  logic        engine_flush_req;
  logic        engine_ack;
  logic        engine_armed;
  logic        engine_flush_ack;
  logic        engine_toggle;
  access_rsp_t engine_rsp;
  logic        valid;
  access_req_t valid_payload;

  // clocks
  // The periods are read here, before the first edge is placed, so that a
  // short period never starts its clock after the power-up resets have ended.
  initial begin
    void'($value$plusargs("requester_period=%d", requester_period));
    forever #(requester_period / 2) pclk = !pclk;
  end

  initial begin
    void'($value$plusargs("engine_period=%d", engine_period));
    #($urandom % engine_period);
    forever #(engine_period / 2) bist_clk = !bist_clk;
  end

  clb_reset_sync u_requester_reset_sync (
      .clk      (pclk),
      .rst_n_in (presetn),
      .rst_n_out(synchronized_rst_n)
  );

  assign requester_rst_n = test_logic_reset ? presetn : synchronized_rst_n;

  clb_reset_sync u_engine_reset_sync (
      .clk      (bist_clk),
      .rst_n_in (bist_rst_n),
      .rst_n_out(engine_rst_n)
  );

  assign start = 1'b1;
  assign start_payload = '{write: 1'b0, addr: '0, wdata: '0, wstrb: '0};

  clb_access_requester #(
      .PAYLOAD_HELD(1'b1)
  ) u_requester (
      .clk             (pclk),
      .rst_n           (requester_rst_n),
      .bist_rst_n      (bist_rst_n),
      .start           (start),
      .start_payload   (start_payload),
      .abandon         (1'b0),
      .pending         (pending),
      .engine_in_reset (engine_in_reset),
      .done            (done),
      .done_rsp        (done_rsp),
      .engine_req      (engine_req),
      .engine_payload  (engine_payload),
      .engine_flush_req(engine_flush_req),
      .engine_ack      (engine_ack),
      .engine_armed    (engine_armed),
      .engine_flush_ack(engine_flush_ack),
      .engine_toggle   (engine_toggle),
      .engine_rsp      (engine_rsp)
  );

  clb_access_responder u_responder (
      .clk          (bist_clk),
      .rst_n        (engine_rst_n),
      .req          (engine_req),
      .payload      (engine_payload),
      .flush_req    (engine_flush_req),
      .ack          (engine_ack),
      .armed        (engine_armed),
      .flush_ack    (engine_flush_ack),
      .serve_toggle (engine_toggle),
      .rsp          (engine_rsp),
      .valid        (valid),
      .valid_payload(valid_payload),
      .serve        (valid),
      .serve_rsp    ('0)
  );

  // first request after each short reset pulse
  // The bounds are the specification's, 11 A + 9 B from the rise of presetn,
  // 10 A + 9 B from the edge that leaves Test-Logic-Reset and 19 A + 10 B from
  // the rise of bist_rst_n. Each run takes the three kinds in turn.
  initial begin
    longint bound;
    longint released;
    longint latency;
    longint worst_kind         [3];
    bit     engine_reset;
    int     kind;
    int     assertion_failures;

    void'($value$plusargs("requester_period=%d", requester_period));
    void'($value$plusargs("engine_period=%d", engine_period));
    void'($value$plusargs("resets=%d", resets));
    if (sim_errors_watch() == 0) $fatal(1, "TEST FAILED access_first: no assertion is watched");

    #(4 * (engine_period + requester_period));
    presetn    = 1'b1;
    bist_rst_n = 1'b1;
    for (int n = 0; n < 3 * resets; n++) begin
      kind = n % 3;
      engine_reset = kind == 2;
      test_logic_reset = kind == 1;
      bound = (engine_reset ? 19 : test_logic_reset ? 10 : 11) * longint'(requester_period) +
          (engine_reset ? 10 : 9) * longint'(engine_period);
      #(20 * (engine_period + requester_period) + $urandom % engine_period);
      if (engine_reset) bist_rst_n = 1'b0;
      else presetn = 1'b0;
      #(1 + $urandom % (requester_period / 2));
      if (test_logic_reset) @(posedge pclk) #1;
      presetn    = 1'b1;
      bist_rst_n = 1'b1;
      released = $time;
      @(posedge engine_req);
      latency = $time - released;
      if (latency > worst_kind[kind]) worst_kind[kind] = latency;
      if (latency > bound) begin
        errors++;
        if (errors < 5)
          $display("first request %0d ps after reset kind %0d, bound %0d ps", latency, kind, bound);
      end
    end

    $display("worst first request after presetn %0d ps, Test-Logic-Reset %0d ps, bist_rst_n %0d ps",
             worst_kind[0], worst_kind[1], worst_kind[2]);
    assertion_failures = sim_errors_seen();
    if (errors + assertion_failures != 0)
      $fatal(
          1,
          "TEST FAILED access_first: %0d of %0d late, %0d assertion failures",
          errors,
          3 * resets,
          assertion_failures
      );
    $display("TEST PASSED access_first");
    $finish;
  end

  // watchdog
  // The limit is 200 cycles of the slower clock for each reset pulse. A pulse
  // whose first request meets its bound takes at most 72.
  initial begin
    int unsigned max_cycles;
    string       clock_name;

    void'($value$plusargs("requester_period=%d", requester_period));
    void'($value$plusargs("engine_period=%d", engine_period));
    void'($value$plusargs("resets=%d", resets));
    max_cycles = 200 * (3 * resets + 1);
    if (engine_period > requester_period) begin
      clock_name = "bist_clk";
      repeat (max_cycles) @(posedge bist_clk);
    end else begin
      clock_name = "pclk";
      repeat (max_cycles) @(posedge pclk);
    end
    $fatal(
        1,
        "TEST FAILED access_first: watchdog after %0d %s cycles, %0d late, %0d assertion failures",
        max_cycles, clock_name, errors, sim_errors_seen());
  end

endmodule
