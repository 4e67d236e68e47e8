  // reference model bookkeeping
  function automatic void model_write(int master, int word_addr, logic [31:0] wdata,
                                      logic [3:0] strb, bit error);
    int unsigned unused;
    int expected_error;
    expected_error = clb_model_access(master, 1, word_addr, wdata, 32'(strb), unused);
    if (trace)
      $display("%0t %s write %03h %08h strb %h error %0d", $time, master == MASTER_TAP ? "tap" : "apb",
               word_addr * 4, wdata, strb, error);
    check(expected_error == 32'(error),
          $sformatf("%s write %03h data %08h strb %h: error %0d, model %0d",
                    master == MASTER_TAP ? "tap" : "apb", word_addr * 4, wdata, strb, error,
                    expected_error));
  endfunction

  function automatic void model_read(int master, int word_addr, logic [31:0] rdata, bit error);
    int unsigned expected;
    int expected_error;
    expected_error = clb_model_access(master, 0, word_addr, 32'd0, 0, expected);
    if (trace)
      $display("%0t %s read %03h %08h error %0d", $time, master == MASTER_TAP ? "tap" : "apb",
               word_addr * 4, rdata, error);
    check(expected_error == 32'(error),
          $sformatf("%s read %03h: error %0d, model %0d", master == MASTER_TAP ? "tap" : "apb",
                    word_addr * 4, error, expected_error));
    if (!error && clb_model_reg_known(word_addr) != 0)
      check(rdata === expected,
            $sformatf("%s read %03h: %08h, model %08h", master == MASTER_TAP ? "tap" : "apb",
                      word_addr * 4, rdata, expected));
  endfunction

  // access through either master
  task automatic reg_write(int master, int word_addr, logic [31:0] wdata, output bit error);
    if (master == MASTER_TAP) tap_write(word_addr, wdata, error);
    else apb_write(word_addr, wdata, error);
  endtask

  task automatic reg_read(int master, int word_addr, output logic [31:0] rdata,
                          output bit error);
    if (master == MASTER_TAP) tap_read(word_addr, rdata, error);
    else apb_read(word_addr, rdata, error);
  endtask

  // a write that the model is told of separately, or not at all
  task automatic raw_write(int master, int word_addr, logic [31:0] wdata, output bit error);
    logic [31:0] rdata;
    logic [1:0] status;
    int cycles;
    if (master == MASTER_TAP) begin
      tap_access_raw(1'b1, word_addr, wdata, rdata, status);
      error = status != ACCESS_OK;
    end else begin
      apb_transfer(1'b1, word_addr * 4, wdata, 4'hF, rdata, error, cycles);
    end
  endtask

  task automatic reg_write_ok(int master, int word_addr, logic [31:0] wdata);
    bit error;
    reg_write(master, word_addr, wdata, error);
    check(!error, $sformatf("write %03h refused", word_addr * 4));
  endtask

  // status reads bypass the model where a bit depends on timing the model cannot see
  task automatic status_peek(output logic [31:0] status);
    logic [31:0] rdata;
    bit error;
    int cycles;
    apb_transfer(1'b0, ADDR_STATUS * 4, 32'd0, 4'h0, rdata, error, cycles);
    check(!error, "STATUS read failed");
    status = rdata;
  endtask

  task automatic wait_status(int bit_index, bit value, int limit, output bit seen);
    logic [31:0] status;
    seen = 1'b0;
    for (int i = 0; i < limit; i++) begin
      status_peek(status);
      if (status[bit_index] == value) begin
        seen = 1'b1;
        break;
      end
    end
  endtask

  // register values for the build
  function automatic logic [31:0] id_value();
    return {8'(NUM_IO), 8'(NUM_LANES), 8'(NUM_DOMAINS), 8'(NUM_CHANNELS)};
  endfunction

  function automatic logic [31:0] id_chains_value();
    return {16'(MAX_CHAIN_LENGTH), 16'(NUM_CHAINS)};
  endfunction

  // writable bits of each register, for an independent check of the model and the design
  function automatic logic [31:0] writable_bits(int word_addr);
    logic [31:0] domains = 32'((1 << NUM_DOMAINS) - 1);
    case (word_addr)
      ADDR_CTRL: return 32'h3;
      ADDR_IRQ_ENABLE: return 32'h1;
      ADDR_CHAIN_CFG: return 32'hFF1F_1FFF;
      ADDR_PATTERN_COUNT: return 32'h00FF_FFFF;
      ADDR_CAPTURE_CFG: return (domains << 16) | 32'h1FFF;
      ADDR_PULSE_CFG: return 32'((64'd1 << (2 * NUM_DOMAINS)) - 1);
      ADDR_TOGGLE_CFG: return 32'hFFFF_0071;
      ADDR_SEED_LO, ADDR_SEED_HI, ADDR_EXPECT_LO, ADDR_EXPECT_HI: return 32'hFFFF_FFFF;
      default: begin
        if (word_addr >= ADDR_MASK_BASE && word_addr < ADDR_MASK_BASE + MASK_WORDS)
          return 32'hFFFF_FFFF;
        return 32'h0;
      end
    endcase
  endfunction

  function automatic bit is_mapped(int word_addr);
    return word_addr <= ADDR_TOGGLE_CFG || (word_addr >= ADDR_SEED_LO &&
        word_addr <= ADDR_RUN_CYCLES) || (word_addr >= ADDR_MASK_BASE &&
        word_addr < ADDR_MASK_BASE + MASK_WORDS);
  endfunction

  // test mode entry through the clock controllers
  task automatic enter_test_mode(int master, bit compressed);
    bit seen;
    reg_write_ok(master, ADDR_CTRL, {30'd0, 1'b1, compressed});
    wait_status(STATUS_TEST_ACTIVE_BIT, 1'b1, 100, seen);
    check(seen, "TEST_ACTIVE not set after TEST_MODE");
    clb_model_set_test_active(1);
  endtask

  // A CTRL write of the value it holds changes nothing, so it is refused exactly while a mode
  // change is open. The first one accepted tells the model that the change has closed.
  task automatic wait_mode_change_closed(int master, int limit);
    logic [31:0] ctrl;
    bit error;
    reg_read(master, ADDR_CTRL, ctrl, error);
    for (int i = 0; i < limit; i++) begin
      raw_write(master, ADDR_CTRL, ctrl, error);
      if (!error) begin
        clb_model_mode_change_closed();
        model_write(master, ADDR_CTRL, ctrl, 4'hF, 1'b0);
        return;
      end
      check(clb_model_mode_change_open() != 0, "CTRL write refused with no mode change open");
    end
    fail("mode change still open");
  endtask

  task automatic leave_test_mode(int master);
    logic [31:0] status;
    bit error;
    reg_write_ok(master, ADDR_CTRL, 32'd0);
    reg_read(master, ADDR_STATUS, status, error);
    check(status[STATUS_TEST_ACTIVE_BIT] === 1'b0, "TEST_ACTIVE still set after TEST_MODE cleared");
    wait_mode_change_closed(master, 400);
  endtask
