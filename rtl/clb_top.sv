module clb_top
  import clb_pkg::*;
#(
    parameter int unsigned NUM_CHAINS = 512,
    parameter int unsigned NUM_CHANNELS = 8,
    parameter int unsigned NUM_DOMAINS = 8,
    parameter int unsigned NUM_LANES = 16,
    parameter int unsigned NUM_IO = 32,
    parameter logic [31:0] IDCODE = 32'h1C1B_0001
) (
    // jtag
    input  logic                    tck,
    input  logic                    trst_n,
    input  logic                    tms,
    input  logic                    tdi,
    output logic                    tdo,
    output logic                    tdo_oe,
    // apb4
    input  logic                    pclk,
    input  logic                    presetn,
    input  logic                    psel,
    input  logic                    penable,
    input  logic                    pwrite,
    input  logic [APB_ADDR_WIDTH-1:0] paddr,
    input  logic [DATA_WIDTH-1:0]   pwdata,
    input  logic [STRB_WIDTH-1:0]   pstrb,
    input  logic [2:0]              pprot,
    output logic [DATA_WIDTH-1:0]   prdata,
    output logic                    pready,
    output logic                    pslverr,
    output logic                    irq,
    // engine
    input  logic                    bist_clk,
    input  logic                    bist_rst_n,
    output logic                    bist_done,
    output logic                    bist_pass,
    // tester channels
    input  logic                    scan_en,
    input  logic [NUM_CHANNELS-1:0] scan_in,
    output logic [NUM_CHANNELS-1:0] scan_out,
    // core under test
    output logic [NUM_CHAINS-1:0]   chain_in,
    input  logic [NUM_CHAINS-1:0]   chain_out,
    output logic                    cut_scan_en,
    output logic                    cut_test_mode,
    // clocks
    input  logic [NUM_DOMAINS-1:0]  func_clk,
    output logic [NUM_DOMAINS-1:0]  dom_clk,
    // serdes lanes
    output logic [NUM_LANES-1:0]    lane_tx_test_en,
    output logic [NUM_LANES-1:0]    lane_tx_test_data,
    output logic                    lane_tx_hiz,
    input  logic [NUM_LANES-1:0]    lane_rx_test_p,
    input  logic [NUM_LANES-1:0]    lane_rx_test_n,
    output logic                    lane_ac_mode,
    output logic                    lane_rx_init,
    // digital pins
    input  logic [NUM_IO-1:0]       core_out,
    input  logic [NUM_IO-1:0]       core_oe,
    output logic [NUM_IO-1:0]       core_in,
    output logic [NUM_IO-1:0]       pad_out,
    output logic [NUM_IO-1:0]       pad_oe,
    input  logic [NUM_IO-1:0]       pad_in
);

  // resets
  logic engine_rst_n;
  logic apb_rst_n;

  clb_reset_sync u_engine_reset_sync (
      .clk      (bist_clk),
      .rst_n_in (bist_rst_n),
      .rst_n_out(engine_rst_n)
  );

  clb_reset_sync u_apb_reset_sync (
      .clk      (pclk),
      .rst_n_in (presetn),
      .rst_n_out(apb_rst_n)
  );

  // register access crossings
  logic        tap_req;
  access_req_t tap_req_payload;
  logic        tap_flush_req;
  logic        tap_ack;
  logic        tap_armed;
  logic        tap_flush_ack;
  logic        tap_serve_toggle;
  access_rsp_t tap_rsp;
  logic        apb_req;
  access_req_t apb_req_payload;
  logic        apb_flush_req;
  logic        apb_ack;
  logic        apb_armed;
  logic        apb_flush_ack;
  logic        apb_serve_toggle;
  access_rsp_t apb_rsp;

  // tap and boundary register
  instruction_e instruction;
  tap_state_e   tap_state;
  logic         bsr_tdo;
  logic         lbist_safe;
  pin_control_t pin_control;

  clb_tap #(
      .IDCODE(IDCODE)
  ) u_tap (
      .tck             (tck),
      .trst_n          (trst_n),
      .tms             (tms),
      .tdi             (tdi),
      .tdo             (tdo),
      .tdo_oe          (tdo_oe),
      .bist_rst_n      (bist_rst_n),
      .instruction     (instruction),
      .tap_state       (tap_state),
      .pin_control     (pin_control),
      .bsr_tdo         (bsr_tdo),
      .engine_req      (tap_req),
      .engine_payload  (tap_req_payload),
      .engine_flush_req(tap_flush_req),
      .engine_ack      (tap_ack),
      .engine_armed    (tap_armed),
      .engine_flush_ack(tap_flush_ack),
      .engine_toggle   (tap_serve_toggle),
      .engine_rsp      (tap_rsp)
  );

  clb_bsr #(
      .NUM_LANES(NUM_LANES),
      .NUM_IO   (NUM_IO)
  ) u_bsr (
      .tck              (tck),
      .trst_n           (trst_n),
      .tdi              (tdi),
      .instruction      (instruction),
      .tap_state        (tap_state),
      .pin_control      (pin_control),
      .bsr_tdo          (bsr_tdo),
      .lbist_safe       (lbist_safe),
      .core_out         (core_out),
      .core_oe          (core_oe),
      .core_in          (core_in),
      .pad_out          (pad_out),
      .pad_oe           (pad_oe),
      .pad_in           (pad_in),
      .lane_tx_test_en  (lane_tx_test_en),
      .lane_tx_test_data(lane_tx_test_data),
      .lane_tx_hiz      (lane_tx_hiz),
      .lane_rx_test_p   (lane_rx_test_p),
      .lane_rx_test_n   (lane_rx_test_n),
      .lane_ac_mode     (lane_ac_mode),
      .lane_rx_init     (lane_rx_init)
  );

  // apb port
  logic irq_status;

  clb_apb_port u_apb_port (
      .pclk            (pclk),
      .rst_n           (apb_rst_n),
      .psel            (psel),
      .penable         (penable),
      .pwrite          (pwrite),
      .paddr           (paddr),
      .pwdata          (pwdata),
      .pstrb           (pstrb),
      .pprot           (pprot),
      .prdata          (prdata),
      .pready          (pready),
      .pslverr         (pslverr),
      .irq             (irq),
      .irq_status      (irq_status),
      .bist_rst_n      (bist_rst_n),
      .engine_req      (apb_req),
      .engine_payload  (apb_req_payload),
      .engine_flush_req(apb_flush_req),
      .engine_ack      (apb_ack),
      .engine_armed    (apb_armed),
      .engine_flush_ack(apb_flush_ack),
      .engine_toggle   (apb_serve_toggle),
      .engine_rsp      (apb_rsp)
  );

  // register file
  config_t                         cfg;
  logic            [NUM_CHAINS-1:0] static_mask;
  logic                            cmd_start;
  logic                            cmd_stop;
  sequencer_status_t               seq_status;
  logic            [RING_WIDTH-1:0] signature;
  logic                            test_active;
  logic           [NUM_DOMAINS-1:0] clock_fault_set;
  logic           [NUM_DOMAINS-1:0] mode_open;

  clb_csr #(
      .NUM_CHAINS  (NUM_CHAINS),
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_DOMAINS (NUM_DOMAINS),
      .NUM_LANES   (NUM_LANES),
      .NUM_IO      (NUM_IO)
  ) u_csr (
      .clk             (bist_clk),
      .rst_n           (engine_rst_n),
      .tap_req         (tap_req),
      .tap_payload     (tap_req_payload),
      .tap_flush_req   (tap_flush_req),
      .tap_ack         (tap_ack),
      .tap_armed       (tap_armed),
      .tap_flush_ack   (tap_flush_ack),
      .tap_serve_toggle(tap_serve_toggle),
      .tap_rsp         (tap_rsp),
      .apb_req         (apb_req),
      .apb_payload     (apb_req_payload),
      .apb_flush_req   (apb_flush_req),
      .apb_ack         (apb_ack),
      .apb_armed       (apb_armed),
      .apb_flush_ack   (apb_flush_ack),
      .apb_serve_toggle(apb_serve_toggle),
      .apb_rsp         (apb_rsp),
      .cfg             (cfg),
      .static_mask     (static_mask),
      .cmd_start       (cmd_start),
      .cmd_stop        (cmd_stop),
      .seq_status      (seq_status),
      .signature       (signature),
      .test_active     (test_active),
      .clock_fault_set (clock_fault_set),
      .mode_open       (mode_open),
      .irq_status      (irq_status),
      .lbist_safe      (lbist_safe),
      .bist_done       (bist_done),
      .bist_pass       (bist_pass)
  );

  // sequencer
  datapath_ctrl_t                   dp_ctrl;
  logic          [NUM_CHANNELS-1:0] channel_data;
  logic                             shift_en;
  logic           [NUM_DOMAINS-1:0] capture_req;
  logic           [NUM_DOMAINS-1:0] capture_done;
  logic           [NUM_DOMAINS-1:0] fast_idle;
  logic           [NUM_DOMAINS-1:0] test_ack;
  logic           [NUM_DOMAINS-1:0] done_fault;

  clb_sequencer #(
      .NUM_CHAINS  (NUM_CHAINS),
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_DOMAINS (NUM_DOMAINS)
  ) u_sequencer (
      .clk         (bist_clk),
      .rst_n       (engine_rst_n),
      .cfg         (cfg),
      .cmd_start   (cmd_start),
      .cmd_stop    (cmd_stop),
      .scan_en     (scan_en),
      .scan_in     (scan_in),
      .channel_data(channel_data),
      .dp_ctrl     (dp_ctrl),
      .signature   (signature),
      .status      (seq_status),
      .test_active (test_active),
      .cut_scan_en (cut_scan_en),
      .cut_test_mode(cut_test_mode),
      .shift_en    (shift_en),
      .capture_req (capture_req),
      .capture_done(capture_done),
      .fast_idle   (fast_idle),
      .test_ack    (test_ack),
      .done_fault  (done_fault)
  );

  // stimulus path
  logic [RING_WIDTH-1:0] ring_state;
  logic [RING_WIDTH-1:0] hold;

  clb_ring_generator #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_ring_generator (
      .clk         (bist_clk),
      .rst_n       (engine_rst_n),
      .ctrl        (dp_ctrl),
      .seed        (cfg.seed),
      .channel_data(channel_data),
      .state       (ring_state)
  );

  clb_low_toggle u_low_toggle (
      .clk          (bist_clk),
      .rst_n        (engine_rst_n),
      .ctrl         (dp_ctrl),
      .toggle_enable(cfg.toggle_enable),
      .toggle_weight(cfg.toggle_weight),
      .toggle_seed  (cfg.toggle_seed),
      .ring_state   (ring_state),
      .hold         (hold)
  );

  clb_phase_shifter #(
      .NUM_CHAINS(NUM_CHAINS)
  ) u_phase_shifter (
      .hold    (hold),
      .chain_in(chain_in)
  );

  // response path
  logic [NUM_CHAINS-1:0]   masked_out;
  logic [NUM_CHANNELS-1:0] compacted;
  logic                    compacted_valid;

  clb_xmask #(
      .NUM_CHAINS  (NUM_CHAINS),
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_xmask (
      .clk         (bist_clk),
      .rst_n       (engine_rst_n),
      .ctrl        (dp_ctrl),
      .channel_data(channel_data),
      .static_mask (static_mask),
      .chain_out   (chain_out),
      .masked_out  (masked_out)
  );

  clb_compactor #(
      .NUM_CHAINS  (NUM_CHAINS),
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_compactor (
      .clk            (bist_clk),
      .rst_n          (engine_rst_n),
      .ctrl           (dp_ctrl),
      .masked_out     (masked_out),
      .compacted      (compacted),
      .compacted_valid(compacted_valid),
      .scan_out       (scan_out)
  );

  clb_misr #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_misr (
      .clk            (bist_clk),
      .rst_n          (engine_rst_n),
      .ctrl           (dp_ctrl),
      .compacted      (compacted),
      .compacted_valid(compacted_valid),
      .signature      (signature)
  );

  // watchdog prescaler, shared by every domain
  logic watchdog_tick;

  clb_watchdog_prescaler u_watchdog_prescaler (
      .clk  (bist_clk),
      .rst_n(engine_rst_n),
      .tick (watchdog_tick)
  );

  // clock controllers, one per domain
  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_domain
    clb_clock_controller u_clock_controller (
        .bist_clk     (bist_clk),
        .engine_rst_n (engine_rst_n),
        .bist_rst_n   (bist_rst_n),
        .watchdog_tick(watchdog_tick),
        .func_clk     (func_clk[d]),
        .dom_clk      (dom_clk[d]),
        .test_mode    (cfg.test_mode),
        .shift_en     (shift_en),
        .capture_req  (capture_req[d]),
        .pulse_count  (cfg.pulses[d]),
        .test_ack     (test_ack[d]),
        .mode_open    (mode_open[d]),
        .capture_done (capture_done[d]),
        .fast_idle    (fast_idle[d]),
        .fault_set    (clock_fault_set[d]),
        .done_fault   (done_fault[d])
    );
  end

endmodule
