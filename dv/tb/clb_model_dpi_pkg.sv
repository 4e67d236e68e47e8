package clb_model_dpi_pkg;

  // lifecycle
  import "DPI-C" function void clb_model_init(
    input int num_chains,
    input int num_channels,
    input int num_domains,
    input int num_lanes,
    input int num_io
  );
  import "DPI-C" function void clb_model_engine_reset();
  import "DPI-C" function void clb_model_set_test_active(input int active);
  import "DPI-C" function void clb_model_mode_change_closed();
  import "DPI-C" function int clb_model_mode_change_open();

  // register access, master 0 is the tap and 1 the apb port
  import "DPI-C" function int clb_model_access(
    input int master,
    input int write,
    input int word_addr,
    input int unsigned wdata,
    input int wstrb,
    output int unsigned rdata
  );

  // events seen by the testbench
  import "DPI-C" function void clb_model_run_complete();
  import "DPI-C" function void clb_model_capture_timeout();
  import "DPI-C" function void clb_model_clock_fault(input int domain);
  import "DPI-C" function void clb_model_run_idle();
  import "DPI-C" function void clb_model_capture_overrun();
  import "DPI-C" function int clb_model_reg_known(input int word_addr);
  import "DPI-C" function int unsigned clb_model_reg_known_mask(input int word_addr);

  // lbist expectations
  import "DPI-C" function longint unsigned clb_model_expected_signature();
  import "DPI-C" function int clb_model_expected_run_cycles();
  import "DPI-C" function int clb_model_signature_known();
  import "DPI-C" function int clb_model_num_shifts();
  import "DPI-C" function void clb_model_chain_in(
    input int shift_index,
    output bit [511:0] value
  );
  import "DPI-C" function int clb_model_capture_domains(input int pattern);

  // core under test
  import "DPI-C" function void clb_model_core_set_x(
    input int chain,
    input int is_x
  );
  import "DPI-C" function void clb_model_domain_stopped(
    input int domain,
    input int stopped
  );

  // boundary-scan pin state, bit DR_WINDOW - 1 of a scan is the last bit shifted in
  localparam int DR_WINDOW = 256;

  import "DPI-C" function void clb_model_pins_trst();
  import "DPI-C" function void clb_model_pins_instruction(input int opcode);
  import "DPI-C" function void clb_model_pins_update_dr(
    input bit [DR_WINDOW-1:0] bits,
    input int count
  );
  import "DPI-C" function void clb_model_pins_pad_in(
    input int unsigned value,
    input int unsigned known
  );
  import "DPI-C" function int unsigned clb_model_pins_core_in();
  import "DPI-C" function int unsigned clb_model_pins_core_in_known();

  // compressed scan
  // Plain arrays, because Verilator takes no open array in an import. Words and care bits
  // beyond the counts are ignored.
  localparam int CS_MAX_WORDS = 8192;
  localparam int CS_MAX_CARES = 8192;

  import "DPI-C" function int clb_model_cs_load(
    input int num_high_cycles,
    input int words[CS_MAX_WORDS]
  );
  import "DPI-C" function int unsigned clb_model_cs_scan_out(input int shift);
  import "DPI-C" function int unsigned clb_model_cs_scan_out_known(input int shift);
  import "DPI-C" function int clb_model_cs_num_shifts();
  import "DPI-C" function int clb_model_cs_encode_cube(
    input int num_shifts,
    input int num_cares,
    input int care_chain[CS_MAX_CARES],
    input int care_pos[CS_MAX_CARES],
    input int care_value[CS_MAX_CARES],
    output int words[CS_MAX_WORDS]
  );
  import "DPI-C" function int unsigned clb_model_cs_chain_bit(
    input int chain,
    input int pos
  );

endpackage
