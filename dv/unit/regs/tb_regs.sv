// tmk_regs unit test: APB access rules, frame sequence and records, with the
// units replaced by stubs driven from the test. Expected values are typed in
// from the register map and frame sequence of the interface specification.
module tb_regs;
  import tmk_pkg::*;

  localparam int unsigned WatchdogCycles = 100000;

  logic           clk = 1'b0;
  logic           rst_n = 1'b1;
  tmk_apb_req_t   apb_req;
  tmk_apb_rsp_t   apb_rsp;
  tmk_frame_cfg_t cfg;
  logic           frame_start;
  logic           frame_abort;
  logic           frame_done;
  logic           rd_idle;
  logic           wr_idle;
  tmk_err_t       rd_err;
  tmk_err_t       wr_err;
  tmk_count_t     count;
  logic           irq;

  tmk_regs u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .apb_req_i    (apb_req),
      .apb_rsp_o    (apb_rsp),
      .cfg_o        (cfg),
      .frame_start_o(frame_start),
      .frame_abort_o(frame_abort),
      .frame_done_i (frame_done),
      .rd_idle_i    (rd_idle),
      .wr_idle_i    (wr_idle),
      .rd_err_i     (rd_err),
      .wr_err_i     (wr_err),
      .count_i      (count),
      .irq_o        (irq)
  );

  always #5 clk = ~clk;

  // Cycle count and watchdog
  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned start_pulses = 0;
  int unsigned last_start_cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("WATCHDOG: no end after %0d cycles", cycle);
      $fatal(1, "tb_regs: watchdog");
    end
  end

  // frame_start is sampled in the middle of the cycle it is high
  always @(negedge clk) begin
    if (rst_n && frame_start) begin
      start_pulses <= start_pulses + 1;
      last_start_cycle <= cycle;
    end
  end

  task automatic expect_equal(string what, logic [31:0] actual, logic [31:0] expected);
    checks++;
    if (actual !== expected) begin
      errors++;
      $display("MISMATCH %s: got 0x%08h, expected 0x%08h (cycle %0d)", what, actual, expected,
               cycle);
    end
  endtask

  // APB transfers, one idle cycle between them. A single driver process runs
  // the protocol and checks the response, so the many call sites stay small
  // after task inlining.
  logic [11:0] op_address;
  logic        op_write;
  logic [31:0] op_data;
  logic [ 3:0] op_strobe;
  logic        op_expect_error;
  logic        op_check_data;
  logic [31:0] op_expected;
  logic [31:0] op_read_data;
  bit          op_go = 1'b0;

  initial begin : apb_driver
    forever begin
      wait (op_go);
      @(posedge clk);
      #1;
      apb_req.psel = 1'b1;
      apb_req.penable = 1'b0;
      apb_req.paddr = op_address;
      apb_req.pwrite = op_write;
      apb_req.pwdata = op_data;
      apb_req.pstrb = op_write ? op_strobe : 4'h0;
      @(posedge clk);
      #1;
      apb_req.penable = 1'b1;
      forever begin
        @(negedge clk);
        if (apb_rsp.pready) break;
        @(posedge clk);
        #1;
      end
      op_read_data = apb_rsp.prdata;
      expect_equal($sformatf("pslverr of %s 0x%03h", op_write ? "write" : "read", op_address),
                   32'(apb_rsp.pslverr), 32'(op_expect_error));
      if (op_check_data) begin
        expect_equal($sformatf("register 0x%03h", op_address), op_read_data, op_expected);
      end
      @(posedge clk);
      #1;
      apb_req.psel = 1'b0;
      apb_req.penable = 1'b0;
      op_go = 1'b0;
    end
  end

  task automatic apb_transfer(input logic [11:0] address, input logic write,
                              input logic [31:0] data, input logic [3:0] strobe,
                              input logic expect_error, input logic check_data,
                              input logic [31:0] expected, output logic [31:0] read_data);
    op_address = address;
    op_write = write;
    op_data = data;
    op_strobe = strobe;
    op_expect_error = expect_error;
    op_check_data = check_data;
    op_expected = expected;
    op_go = 1'b1;
    wait (!op_go);
    read_data = op_read_data;
  endtask

  task automatic write_reg(input logic [11:0] address, input logic [31:0] data,
                           input logic [3:0] strobe = 4'hF);
    logic [31:0] unused_data;
    apb_transfer(address, 1'b1, data, strobe, 1'b0, 1'b0, '0, unused_data);
  endtask

  task automatic read_reg(input logic [11:0] address, output logic [31:0] data);
    apb_transfer(address, 1'b0, '0, '0, 1'b0, 1'b0, '0, data);
  endtask

  task automatic check_reg(input logic [11:0] address, input logic [31:0] expected);
    logic [31:0] unused_data;
    apb_transfer(address, 1'b0, '0, '0, 1'b0, 1'b1, expected, unused_data);
  endtask

  task automatic wait_cycles(int unsigned count_cycles);
    repeat (count_cycles) @(posedge clk);
    #1;
  endtask

  // Stub for the end of a frame: one frame_done pulse in the next cycle
  task automatic pulse_done();
    @(posedge clk);
    #1;
    frame_done = 1'b1;
    @(posedge clk);
    #1;
    frame_done = 1'b0;
  endtask

  task automatic pulse_error(input tmk_err_t read_error, input tmk_err_t write_error);
    @(posedge clk);
    #1;
    rd_err = read_error;
    wr_err = write_error;
    @(posedge clk);
    #1;
    rd_err = '0;
    wr_err = '0;
  endtask

  task automatic pulse_count(input tmk_count_t value);
    @(posedge clk);
    #1;
    count = value;
    @(posedge clk);
    #1;
    count = '0;
  endtask

  task automatic expect_start(string what, int unsigned pulses_before);
    wait_cycles(3);
    expect_equal({what, ": frame_start pulses"}, start_pulses, pulses_before + 1);
  endtask

  // Record r holds the frame with this sequence number, cause and check bits
  task automatic check_record(int unsigned record, logic [31:0] seq, logic [31:0] cause,
                              logic [31:0] cfg_err);
    logic [11:0] base;
    base = 12'h200 + 12'(record * 12'h040);
    check_reg(base + 12'h00, seq);
    check_reg(base + 12'h04, cause);
    check_reg(base + 12'h08, cfg_err);
  endtask

  task automatic ack_all();
    write_reg(12'h014, 32'h3);
    write_reg(12'h00C, 32'h7);
  endtask

  // Reset values from the register map
  typedef struct {
    logic [11:0] address;
    logic [31:0] value;
    logic [31:0] mask;
  } reg_entry_t;

  reg_entry_t map[$];

  function automatic void build_map();
    map.push_back('{12'h020, 32'd1280, 32'h0000_07FF});
    map.push_back('{12'h024, 32'd800, 32'h0000_07FF});
    map.push_back('{12'h028, 32'd128, 32'h0000_00FF});
    map.push_back('{12'h02C, 32'd1, 32'h0000_0001});
    map.push_back('{12'h030, 32'd0, 32'hFFFF_FFFF});
    map.push_back('{12'h034, 32'd1280, 32'hFFFF_FFFF});
    map.push_back('{12'h038, 32'd0, 32'hFFFF_FFFF});
    map.push_back('{12'h03C, 32'd1280, 32'hFFFF_FFFF});
    map.push_back('{12'h040, 32'd0, 32'hFFFF_FFFF});
    map.push_back('{12'h044, 32'd1280, 32'hFFFF_FFFF});
    map.push_back('{12'h048, 32'd0, 32'hFFFF_FFFF});
    map.push_back('{12'h04C, 32'd704, 32'hFFFF_FFFF});
    map.push_back('{12'h050, 32'd0, 32'hFFFF_FFFF});
    map.push_back('{12'h054, 32'd704, 32'hFFFF_FFFF});
    map.push_back('{12'h058, 32'd0, 32'hFFFF_FFFF});
    map.push_back('{12'h05C, 32'd2560, 32'hFFFF_FFFF});
    map.push_back('{12'h060, 32'd0, 32'hFFFF_FFFF});
    map.push_back('{12'h064, 32'd1280, 32'hFFFF_FFFF});
    map.push_back('{12'h068, 32'd6, 32'h0000_001F});
    map.push_back('{12'h06C, 32'd1, 32'h0000_0007});
    map.push_back('{12'h070, 32'h5556_6667, 32'h7777_7777});
    map.push_back('{12'h074, 32'h3444_4455, 32'h7777_7777});
    map.push_back('{12'h078, 32'h2222_3333, 32'h7777_7777});
    map.push_back('{12'h07C, 32'h0011_1112, 32'h0077_7777});
    map.push_back('{12'h080, 32'h0000_0010, 32'h0000_FFFF});
    map.push_back('{12'h084, 32'h0000_0101, 32'h0000_7F01});
    map.push_back('{12'h088, 32'h0000_0003, 32'h0000_0003});
    map.push_back('{12'h08C, 32'd0, 32'h0000_0007});
    map.push_back('{12'h090, 32'h0002_0000, 32'h007F_7F01});
    map.push_back('{12'h094, 32'd0, 32'h0000_00FF});
    map.push_back('{12'h100, 32'h0000_0D0E, 32'h0000_0F0F});
    map.push_back('{12'h104, 32'h0000_0D02, 32'h0000_0F0F});
    map.push_back('{12'h108, 32'h0000_000D, 32'h0000_0F0F});
    map.push_back('{12'h10C, 32'h0000_0003, 32'h0000_0F0F});
    map.push_back('{12'h110, 32'h0000_030E, 32'h0000_0F0F});
    map.push_back('{12'h114, 32'h0000_0302, 32'h0000_0F0F});
    for (int point = 6; point < 24; point++) begin
      map.push_back('{12'(12'h100 + 4 * point), 32'd0, 32'h0000_0F0F});
    end
  endfunction

  task automatic restore_config();
    foreach (map[index]) begin
      write_reg(map[index].address, map[index].value);
    end
  endtask

  // Register access rules
  task automatic test_reset_and_map();
    logic [31:0] data;
    logic [11:0] unmapped[$] = '{
        12'h01C,
        12'h098,
        12'h0FC,
        12'h160,
        12'h1FC,
        12'h224,
        12'h23C,
        12'h264,
        12'h27C,
        12'h280,
        12'hFFC,
        12'h002,
        12'h021,
        12'h103
    };

    check_reg(12'h000, 32'h544D_4B12);
    check_reg(12'h004, 32'h0);
    check_reg(12'h008, 32'h8);
    check_reg(12'h00C, 32'h0);
    check_reg(12'h010, 32'h0);
    check_reg(12'h014, 32'h0);
    check_reg(12'h018, 32'h0);
    foreach (map[index]) begin
      check_reg(map[index].address, map[index].value);
    end
    expect_equal("shadow mode after reset", 32'(cfg.sgm_enable), 0);
    expect_equal("shadow P1 after reset", 32'(cfg.sgm_p1), 0);
    expect_equal("shadow P2 after reset", 32'(cfg.sgm_p2), 2);
    expect_equal("shadow search offset after reset", 32'(cfg.search_offset), 0);
    for (int word = 0; word < 9; word++) begin
      check_reg(12'(12'h200 + 4 * word), 32'h0);
      check_reg(12'(12'h240 + 4 * word), 32'h0);
    end

    // Writable bits and byte strobes
    foreach (map[index]) begin
      write_reg(map[index].address, 32'hFFFF_FFFF);
      check_reg(map[index].address, map[index].mask);
      write_reg(map[index].address, 32'h0);
      write_reg(map[index].address, 32'hFFFF_FFFF, 4'b0100);
      check_reg(map[index].address, map[index].mask & 32'h00FF_0000);
      write_reg(map[index].address, 32'h0000_0000, 4'b1011);
      check_reg(map[index].address, map[index].mask & 32'h00FF_0000);
      write_reg(map[index].address, map[index].value);
    end
    write_reg(12'h010, 32'hFFFF_FFFF);
    check_reg(12'h010, 32'h7);
    write_reg(12'h010, 32'hFFFF_FFFF, 4'b1110);
    write_reg(12'h010, 32'h0, 4'b1110);
    check_reg(12'h010, 32'h7);
    write_reg(12'h010, 32'h0);

    // Read-only registers ignore writes without an error
    write_reg(12'h000, 32'h0);
    write_reg(12'h008, 32'hFFFF_FFFF);
    write_reg(12'h018, 32'h1234);
    write_reg(12'h204, 32'hFFFF_FFFF);
    check_reg(12'h000, 32'h544D_4B12);
    check_reg(12'h008, 32'h8);
    check_reg(12'h018, 32'h0);
    check_reg(12'h204, 32'h0);

    // Unmapped offsets answer with an error, read zero and write nothing
    foreach (unmapped[index]) begin
      apb_transfer(unmapped[index], 1'b1, 32'hFFFF_FFFF, 4'hF, 1'b1, 1'b0, '0, data);
      apb_transfer(unmapped[index], 1'b0, '0, '0, 1'b1, 1'b1, '0, data);
    end
    foreach (map[index]) begin
      check_reg(map[index].address, map[index].value);
    end

    // CTRL with byte 0 disabled starts nothing
    write_reg(12'h004, 32'h1, 4'b1110);
    wait_cycles(4);
    expect_equal("start pulses after a masked START", start_pulses, 0);
    check_reg(12'h008, 32'h8);
    check_reg(12'h018, 32'h0);
  endtask

  // One frame with counters, shadow and record
  task automatic test_single_frame();
    tmk_frame_cfg_t expected;
    int unsigned    launch_cycle;
    int unsigned    end_cycle;
    tmk_count_t     counts;

    write_reg(12'h020, 32'd640);
    write_reg(12'h024, 32'd96);
    write_reg(12'h028, 32'd64);
    write_reg(12'h02C, 32'd0);
    write_reg(12'h030, 32'h1000_0040);
    write_reg(12'h034, 32'd704);
    write_reg(12'h038, 32'h2000_0000);
    write_reg(12'h03C, 32'd640);
    write_reg(12'h040, 32'h3000_0FC0);
    write_reg(12'h044, 32'd1024);
    write_reg(12'h048, 32'h4000_0000);
    write_reg(12'h04C, 32'd384);
    write_reg(12'h050, 32'h4100_0000);
    write_reg(12'h054, 32'd384);
    write_reg(12'h058, 32'h5000_0000);
    write_reg(12'h05C, 32'd1280);
    write_reg(12'h060, 32'h6000_0000);
    write_reg(12'h064, 32'd640);
    write_reg(12'h068, 32'd3);
    write_reg(12'h06C, 32'd2);
    write_reg(12'h070, 32'h7654_3210);
    write_reg(12'h07C, 32'h0054_3210);
    write_reg(12'h080, 32'h0000_2D14);
    write_reg(12'h084, 32'h0000_0A00);
    write_reg(12'h088, 32'h2);
    write_reg(12'h08C, 32'h5);
    write_reg(12'h090, 32'hFFB5_9401);
    write_reg(12'h094, 32'hFFFF_A5C0);
    write_reg(12'h100, 32'h0000_0303);
    write_reg(12'h104, 32'h0000_0D0D);
    write_reg(12'h108, 32'h0000_0F01);
    write_reg(12'h15C, 32'h0000_0808);

    expected = cfg;
    expected.width = 11'd640;
    expected.height = 11'd96;
    expected.ndisp = 8'd64;
    expected.outside_invalid = 1'b0;
    expected.ly_base = 32'h1000_0040;
    expected.ly_stride = 32'd704;
    expected.luv_base = 32'h2000_0000;
    expected.luv_stride = 32'd640;
    expected.ry_base = 32'h3000_0FC0;
    expected.ry_stride = 32'd1024;
    expected.mesh_l_base = 32'h4000_0000;
    expected.mesh_l_stride = 32'd384;
    expected.mesh_r_base = 32'h4100_0000;
    expected.mesh_r_stride = 32'd384;
    expected.disp_base = 32'h5000_0000;
    expected.disp_stride = 32'd1280;
    expected.conf_base = 32'h6000_0000;
    expected.conf_stride = 32'd640;
    expected.census_count = 5'd3;
    expected.census_point[0] = '{dx: 3'sd3, dy: 3'sd3};
    expected.census_point[1] = '{dx: -3'sd3, dy: -3'sd3};
    expected.census_point[2] = '{dx: 3'sd1, dy: -3'sd1};
    expected.census_point[23] = '{dx: 3'sd0, dy: 3'sd0};
    expected.weight_shift = 3'd2;
    for (int entry = 0; entry < 8; entry++) begin
      expected.weight_table[entry] = 3'(entry);
    end
    for (int entry = 24; entry < 30; entry++) begin
      expected.weight_table[entry] = 3'(entry - 24);
    end
    expected.uniqueness = 8'd20;
    expected.margin_floor = 8'd45;
    expected.lr_enable = 1'b0;
    expected.lr_threshold = 7'd10;
    expected.median_enable = 1'b0;
    expected.refine_enable = 1'b1;
    expected.conf_gain = 3'd5;
    expected.sgm_enable = 1'b1;
    expected.sgm_p1 = 7'd20;
    expected.sgm_p2 = 7'd53;
    expected.search_offset = 8'd192;

    write_reg(12'h010, 32'h1);
    write_reg(12'h004, 32'h1);
    expect_start("single frame", 0);
    launch_cycle = last_start_cycle;
    expect_equal("shadow after launch", 32'(cfg == expected), 1);
    check_reg(12'h008, 32'h1);
    check_reg(12'h018, 32'h1);

    // A working register write does not reach the running frame
    write_reg(12'h028, 32'd32);
    write_reg(12'h094, 32'h0000_0011);
    check_reg(12'h094, 32'h0000_0011);
    expect_equal("shadow after a working write", 32'(cfg == expected), 1);

    // Counter events, some in one cycle
    counts = '0;
    counts.rd_burst = 1'b1;
    repeat (5) pulse_count(counts);
    counts = '0;
    counts.wr_burst = 1'b1;
    counts.miss_left = 1'b1;
    repeat (3) pulse_count(counts);
    counts = '0;
    counts.miss_left = 1'b1;
    counts.miss_right = 1'b1;
    counts.invalid_pixel = 1'b1;
    repeat (2) pulse_count(counts);
    counts = '0;
    counts.miss_left = 1'b1;
    counts.invalid_pixel = 1'b1;
    repeat (2) pulse_count(counts);

    // The frame ends when frame_done meets idle reads
    rd_idle = 1'b0;
    pulse_done();
    wait_cycles(3);
    check_reg(12'h008, 32'h1);
    @(posedge clk);
    #1;
    rd_idle   = 1'b1;
    end_cycle = cycle;
    wait_cycles(2);
    expect_equal("irq after DONE", 32'(irq), 1);
    check_reg(12'h008, 32'h8);
    check_reg(12'h00C, 32'h1);
    check_reg(12'h014, 32'h1);
    check_record(0, 0, 0, 0);
    check_reg(12'h20C, end_cycle - launch_cycle + 1);
    check_reg(12'h210, 5);
    check_reg(12'h214, 3);
    check_reg(12'h218, 7);
    check_reg(12'h21C, 2);
    check_reg(12'h220, 4);
    check_record(1, 0, 0, 0);

    // W1C, then irq follows one cycle later
    write_reg(12'h00C, 32'h1, 4'b1110);
    check_reg(12'h00C, 32'h1);
    write_reg(12'h00C, 32'h6);
    check_reg(12'h00C, 32'h1);
    write_reg(12'h00C, 32'h1);
    check_reg(12'h00C, 32'h0);
    expect_equal("irq after clear", 32'(irq), 0);
    write_reg(12'h014, 32'h1, 4'b1110);
    check_reg(12'h014, 32'h1);
    write_reg(12'h014, 32'h1);
    check_reg(12'h014, 32'h0);
    check_record(0, 0, 0, 0);
    write_reg(12'h010, 32'h0);
    restore_config();
  endtask

  // Pending start, overrun, records and HOLD
  task automatic test_back_to_back();
    int unsigned pulses;
    tmk_count_t  counts;

    pulses = start_pulses;
    write_reg(12'h004, 32'h1);
    expect_start("frame 1", pulses);
    check_reg(12'h018, 32'h2);
    write_reg(12'h028, 32'd64);
    write_reg(12'h090, 32'h0005_0301);
    write_reg(12'h004, 32'h1);
    check_reg(12'h008, 32'h5);
    write_reg(12'h094, 32'h0000_00C0);
    write_reg(12'h004, 32'h1);
    check_reg(12'h00C, 32'h4);
    expect_equal("shadow ndisp of frame 1", 32'(cfg.ndisp), 128);
    expect_equal("shadow search offset of frame 1", 32'(cfg.search_offset), 0);
    expect_equal("shadow mode of frame 1", 32'(cfg.sgm_enable), 0);
    expect_equal("shadow P1 of frame 1", 32'(cfg.sgm_p1), 0);
    expect_equal("shadow P2 of frame 1", 32'(cfg.sgm_p2), 2);

    // Frame 1 ends, the pending start launches as frame 2
    pulses = start_pulses;
    pulse_done();
    expect_start("frame 2", pulses);
    expect_equal("shadow ndisp of frame 2", 32'(cfg.ndisp), 64);
    expect_equal("shadow mode of frame 2", 32'(cfg.sgm_enable), 1);
    expect_equal("shadow P1 of frame 2", 32'(cfg.sgm_p1), 3);
    expect_equal("shadow P2 of frame 2", 32'(cfg.sgm_p2), 5);
    expect_equal("shadow search offset of frame 2", 32'(cfg.search_offset), 192);
    check_reg(12'h018, 32'h3);
    check_record(1, 1, 0, 0);
    check_reg(12'h014, 32'h2);

    // Counters start from zero at every launch
    check_reg(12'h250, 32'd0);
    check_reg(12'h258, 32'd0);
    check_reg(12'h260, 32'd0);
    counts = '0;
    counts.miss_right = 1'b1;
    pulse_count(counts);

    // Frame 3 needs record 1 again, which is full, so it holds
    write_reg(12'h004, 32'h1);
    pulse_done();
    wait_cycles(3);
    check_reg(12'h014, 32'h3);
    check_record(0, 2, 0, 0);
    check_reg(12'h21C, 32'd1);
    check_reg(12'h210, 32'd0);
    check_reg(12'h008, 32'h14);
    check_reg(12'h018, 32'h3);
    write_reg(12'h014, 32'h1);
    check_reg(12'h008, 32'h14);
    pulses = start_pulses;
    write_reg(12'h014, 32'h2);
    expect_start("frame 3 after acknowledge", pulses);
    check_reg(12'h008, 32'h1);
    pulse_done();
    wait_cycles(2);
    check_record(1, 3, 0, 0);
    check_reg(12'h00C, 32'h5);
    ack_all();
    expect_equal("shadow search offset of frame 3", 32'(cfg.search_offset), 192);
    write_reg(12'h028, 32'd128);
    write_reg(12'h090, 32'h0002_0000);
    write_reg(12'h094, 32'h0);
  endtask

  // AXI errors, software abort and the cases where requests meet
  task automatic test_errors_and_abort();
    tmk_err_t    read_error;
    tmk_err_t    write_error;
    int unsigned pulses;

    // Read error while traffic is outstanding
    pulses = start_pulses;
    write_reg(12'h004, 32'h1);
    expect_start("error frame", pulses);
    rd_idle = 1'b0;
    wr_idle = 1'b0;
    read_error = '0;
    read_error.rd_decerr = 1'b1;
    pulse_error(read_error, '0);
    wait_cycles(1);
    expect_equal("frame_abort after DECERR", 32'(frame_abort), 1);
    check_reg(12'h008, 32'h3);

    // Two errors in one cycle, ABORT and START while aborting
    read_error = '0;
    read_error.rd_slverr = 1'b1;
    write_error = '0;
    write_error.wr_slverr = 1'b1;
    pulse_error(read_error, write_error);
    write_reg(12'h004, 32'h1);
    check_reg(12'h008, 32'h7);
    write_reg(12'h004, 32'h2);
    check_reg(12'h008, 32'h3);
    write_reg(12'h004, 32'h1);
    check_reg(12'h008, 32'h7);
    rd_idle = 1'b1;
    wait_cycles(4);
    check_reg(12'h008, 32'h7);
    pulses  = start_pulses;
    wr_idle = 1'b1;
    expect_start("pending start after an error", pulses);
    expect_equal("frame_abort after the end", 32'(frame_abort), 0);
    check_record(0, 4, 32'h1C, 0);
    check_reg(12'h00C, 32'h3);

    // Software abort of the running frame
    write_reg(12'h004, 32'h2);
    wait_cycles(2);
    check_record(1, 5, 32'h2, 0);
    check_reg(12'h008, 32'h8);
    ack_all();

    // START and ABORT in one write
    write_reg(12'h004, 32'h3);
    wait_cycles(3);
    check_reg(12'h008, 32'h8);
    check_reg(12'h018, 32'h6);

    // ABORT cancels a start held for its record
    pulses = start_pulses;
    write_reg(12'h004, 32'h1);
    expect_start("frame 6", pulses);
    pulse_done();
    write_reg(12'h004, 32'h1);
    expect_start("frame 7", pulses + 1);
    pulse_done();
    write_reg(12'h004, 32'h1);
    check_reg(12'h008, 32'h14);
    write_reg(12'h004, 32'h2);
    check_reg(12'h008, 32'h8);
    ack_all();
    wait_cycles(4);
    expect_equal("start pulses after a cancelled start", start_pulses, pulses + 2);
    check_reg(12'h018, 32'h8);
  endtask

  // Writes in the cycle a frame ends
  task automatic test_same_cycle();
    int unsigned pulses;

    // ABORT, INT_STATUS clear and REC_ACK set in the end cycle
    pulses = start_pulses;
    write_reg(12'h004, 32'h1);
    expect_start("frame 8", pulses);
    fork
      write_reg(12'h004, 32'h2);
      begin
        @(posedge clk);
        @(posedge clk);
        #1;
        frame_done = 1'b1;
        @(posedge clk);
        #1;
        frame_done = 1'b0;
      end
    join
    wait_cycles(2);
    check_record(0, 8, 0, 0);
    check_reg(12'h00C, 32'h1);

    pulses = start_pulses;
    write_reg(12'h004, 32'h1);
    expect_start("frame 9", pulses);
    fork
      write_reg(12'h00C, 32'h1);
      begin
        @(posedge clk);
        @(posedge clk);
        #1;
        frame_done = 1'b1;
        @(posedge clk);
        #1;
        frame_done = 1'b0;
      end
    join
    check_reg(12'h00C, 32'h1);
    check_reg(12'h014, 32'h3);
    check_record(1, 9, 0, 0);
    ack_all();

    // START in the end cycle launches next without an overrun
    pulses = start_pulses;
    write_reg(12'h004, 32'h1);
    expect_start("frame 10", pulses);
    fork
      write_reg(12'h004, 32'h1);
      begin
        @(posedge clk);
        @(posedge clk);
        #1;
        frame_done = 1'b1;
        @(posedge clk);
        #1;
        frame_done = 1'b0;
      end
    join
    wait_cycles(3);
    expect_equal("start pulses after START in the end cycle", start_pulses, pulses + 2);
    check_reg(12'h00C, 32'h1);
    check_reg(12'h008, 32'h1);

    // START in the cycle a pending start launches
    write_reg(12'h014, 32'h1);
    write_reg(12'h004, 32'h1);
    check_reg(12'h008, 32'h5);
    pulses = start_pulses;
    fork
      write_reg(12'h004, 32'h1);
      begin
        @(posedge clk);
        #1;
        frame_done = 1'b1;
        @(posedge clk);
        #1;
        frame_done = 1'b0;
      end
    join
    wait_cycles(3);
    expect_equal("start pulses after START in the launch cycle", start_pulses, pulses + 1);
    check_reg(12'h00C, 32'h1);
    check_reg(12'h008, 32'h5);
    check_record(1, 11, 0, 0);
    ack_all();
    pulse_done();
    wait_cycles(3);
    check_record(0, 12, 0, 0);
    expect_equal("start pulses after the pending frame", start_pulses, pulses + 2);
    check_reg(12'h008, 32'h1);

    // REC_ACK of the record being written in the end cycle
    fork
      write_reg(12'h014, 32'h2);
      begin
        @(posedge clk);
        @(posedge clk);
        #1;
        frame_done = 1'b1;
        @(posedge clk);
        #1;
        frame_done = 1'b0;
      end
    join
    check_reg(12'h014, 32'h3);
    check_record(1, 13, 0, 0);
    ack_all();

    // ABORT in the cycle a pending start would launch: the start is cancelled
    pulses = start_pulses;
    write_reg(12'h004, 32'h1);
    expect_start("frame 14", pulses);
    write_reg(12'h004, 32'h1);
    check_reg(12'h008, 32'h5);
    fork
      write_reg(12'h004, 32'h2);
      begin
        @(posedge clk);
        #1;
        frame_done = 1'b1;
        @(posedge clk);
        #1;
        frame_done = 1'b0;
      end
    join
    wait_cycles(4);
    expect_equal("start pulses after ABORT in the launch cycle", start_pulses, pulses + 1);
    expect_equal("frame_abort after ABORT in the launch cycle", 32'(frame_abort), 0);
    check_reg(12'h008, 32'h8);
    check_reg(12'h018, 32'd15);
    check_record(0, 14, 0, 0);
    check_reg(12'h00C, 32'h1);
    ack_all();
  endtask

  // Every configuration check, one failure at a time and one pair
  task automatic config_case(string what, logic [11:0] address, logic [31:0] value,
                             logic [31:0] expected_bits, logic [11:0] second_address = 12'h000,
                             logic [31:0] second_value = 0);
    logic [31:0] seq;
    int unsigned pulses;

    read_reg(12'h018, seq);
    write_reg(address, value);
    if (second_address != 12'h000) begin
      write_reg(second_address, second_value);
    end
    pulses = start_pulses;
    write_reg(12'h004, 32'h1);
    wait_cycles(4);
    if (expected_bits == 0) begin
      expect_equal({what, ": frame_start"}, start_pulses, pulses + 1);
      pulse_done();
      wait_cycles(2);
      check_record(32'(seq[0]), seq, 0, 0);
    end else begin
      expect_equal({what, ": frame_start"}, start_pulses, pulses);
      check_record(32'(seq[0]), seq, 32'h1, expected_bits);
      check_reg(12'h00C, 32'h3);
    end
    check_reg(12'h008, 32'h8);
    ack_all();
    restore_config();
  endtask

  task automatic test_config_checks();
    config_case("width 0", 12'h020, 0, 32'h001);
    config_case("width 24", 12'h020, 24, 32'h001);
    config_case("width 1296", 12'h020, 1296, 32'h339);
    config_case("width 16", 12'h020, 16, 32'h000);
    config_case("height 0", 12'h024, 0, 32'h002);
    config_case("height 816", 12'h024, 816, 32'h002);
    config_case("height 8", 12'h024, 8, 32'h002);
    config_case("height 16", 12'h024, 16, 32'h000);
    config_case("ndisp 0", 12'h028, 0, 32'h004);
    config_case("ndisp 24", 12'h028, 24, 32'h004);
    config_case("ndisp 144", 12'h028, 144, 32'h004);
    config_case("ndisp 16", 12'h028, 16, 32'h000);
    config_case("luma base", 12'h030, 32'h20, 32'h008);
    config_case("luma stride short", 12'h034, 1216, 32'h008);
    config_case("chroma stride odd", 12'h03C, 1290, 32'h010);
    config_case("right base", 12'h040, 32'h1, 32'h020);
    config_case("left mesh stride", 12'h04C, 640, 32'h040);
    config_case("right mesh stride", 12'h054, 0, 32'h080);
    config_case("right mesh base", 12'h050, 32'hFFFF_FFC0, 32'h000);
    config_case("disparity stride", 12'h05C, 2496, 32'h100);
    config_case("confidence base", 12'h060, 32'h1000_0010, 32'h200);
    config_case("census count 0", 12'h068, 0, 32'h400);
    config_case("census count 25", 12'h068, 25, 32'h400);
    config_case("census count 24", 12'h068, 24, 32'h000);
    config_case("census point 5 dx -4", 12'h114, 32'h0000_030C, 32'h800);
    config_case("census point 0 dy -4", 12'h100, 32'h0000_0C0E, 32'h800);
    config_case("census point 6 unused", 12'h118, 32'h0000_0404, 32'h000);
    config_case("census point 6 used", 12'h118, 32'h0000_0004, 32'h800, 12'h068, 7);
    config_case("width and count", 12'h020, 0, 32'h401, 12'h068, 0);
    config_case("small legal frame", 12'h020, 16, 32'h000, 12'h04C, 64);

    // Search window: OFFSET + NDISP of the programmed values at most 256
    config_case("offset 128 ndisp 128", 12'h094, 128, 32'h0000);
    config_case("offset 129 ndisp 128", 12'h094, 129, 32'h1000);
    config_case("offset 1 ndisp 128", 12'h094, 1, 32'h0000);
    config_case("offset 255 ndisp 128", 12'h094, 255, 32'h1000);
    config_case("offset 240 ndisp 16", 12'h094, 240, 32'h0000, 12'h028, 16);
    config_case("offset 241 ndisp 16", 12'h094, 241, 32'h1000, 12'h028, 16);
    config_case("offset 255 ndisp 16", 12'h094, 255, 32'h1000, 12'h028, 16);
    config_case("offset 160 ndisp 64", 12'h094, 160, 32'h0000, 12'h028, 64);
    config_case("offset 193 ndisp 64", 12'h094, 193, 32'h1000, 12'h028, 64);
    config_case("offset 200 ndisp 144", 12'h094, 200, 32'h1004, 12'h028, 144);
    config_case("offset 1 ndisp 255", 12'h094, 1, 32'h0004, 12'h028, 255);
    config_case("offset 2 ndisp 255", 12'h094, 2, 32'h1004, 12'h028, 255);
    config_case("offset 255 ndisp 0", 12'h094, 255, 32'h0004, 12'h028, 0);
    config_case("offset 250 width 0", 12'h094, 250, 32'h1001, 12'h020, 0);
    config_case("offset 129 count 25", 12'h094, 129, 32'h1400, 12'h068, 25);
  endtask

  // Reset in the middle of a frame, then an access in the first cycle after it
  task automatic test_reset();
    int unsigned        pulses;
    logic        [31:0] data;
    logic               error;
    tmk_count_t         counts;

    write_reg(12'h010, 32'h7);
    write_reg(12'h094, 32'h0000_0033);
    pulses = start_pulses;
    write_reg(12'h004, 32'h1);
    expect_start("frame before reset", pulses);
    expect_equal("shadow search offset before reset", 32'(cfg.search_offset), 32'h33);
    write_reg(12'h004, 32'h1);
    write_reg(12'h004, 32'h1);
    rd_idle = 1'b0;
    wr_idle = 1'b0;
    counts = '0;
    counts.rd_burst = 1'b1;
    pulse_count(counts);
    wait_cycles(2);
    expect_equal("irq before reset", 32'(irq), 1);
    check_reg(12'h008, 32'h5);

    @(posedge clk);
    #2;
    rst_n = 1'b0;
    #1;
    expect_equal("pready in reset", 32'(apb_rsp.pready), 0);
    expect_equal("irq in reset", 32'(irq), 0);
    expect_equal("frame_abort in reset", 32'(frame_abort), 0);
    expect_equal("frame_start in reset", 32'(frame_start), 0);
    rd_idle = 1'b1;
    wr_idle = 1'b1;
    wait_cycles(3);
    expect_equal("pready in reset", 32'(apb_rsp.pready), 0);

    // Setup phase in the first cycle after reset
    @(negedge clk);
    rst_n = 1'b1;
    apb_req.psel = 1'b1;
    apb_req.penable = 1'b0;
    apb_req.paddr = 12'h018;
    apb_req.pwrite = 1'b0;
    apb_req.pstrb = '0;
    @(posedge clk);
    #1;
    apb_req.penable = 1'b1;
    @(negedge clk);
    expect_equal("pready after reset", 32'(apb_rsp.pready), 1);
    data  = apb_rsp.prdata;
    error = apb_rsp.pslverr;
    @(posedge clk);
    #1;
    apb_req.psel = 1'b0;
    apb_req.penable = 1'b0;
    expect_equal("SEQ read in the first cycle after reset", data, 0);
    expect_equal("pslverr in the first cycle after reset", 32'(error), 0);
    check_reg(12'h008, 32'h8);
    check_reg(12'h00C, 32'h0);
    check_reg(12'h010, 32'h0);
    check_reg(12'h014, 32'h0);
    check_reg(12'h200, 32'h0);
    foreach (map[index]) begin
      check_reg(map[index].address, map[index].value);
    end
    expect_equal("start pulses after reset", start_pulses, pulses + 1);
    expect_equal("shadow search offset after reset", 32'(cfg.search_offset), 0);

    // A correct frame after the reset, counters from zero
    pulses = start_pulses;
    write_reg(12'h004, 32'h1);
    expect_start("frame after reset", pulses);
    repeat (2) pulse_count(counts);
    pulse_done();
    wait_cycles(2);
    check_record(0, 0, 0, 0);
    check_reg(12'h210, 32'd2);
    ack_all();

    // Reset during an access phase: the read completes after the reset
    fork
      check_reg(12'h000, 32'h544D_4B12);
      begin
        @(posedge clk);
        @(posedge clk);
        #2;
        rst_n = 1'b0;
        #1;
        expect_equal("pready in reset during an access", 32'(apb_rsp.pready), 0);
        wait_cycles(2);
        @(negedge clk);
        rst_n = 1'b1;
      end
    join
    check_reg(12'h018, 32'h0);
    check_reg(12'h008, 32'h8);
  endtask

  initial begin
    apb_req = '0;
    frame_done = 1'b0;
    rd_idle = 1'b1;
    wr_idle = 1'b1;
    rd_err = '0;
    wr_err = '0;
    count = '0;
    build_map();

    #1;
    rst_n = 1'b0;
    wait_cycles(2);
    expect_equal("pready in reset", 32'(apb_rsp.pready), 0);
    @(negedge clk);
    rst_n = 1'b1;

    test_reset_and_map();
    test_single_frame();
    test_back_to_back();
    test_errors_and_abort();
    test_same_cycle();
    test_config_checks();
    test_reset();

    $display("tb_regs: %0d checks, %0d mismatches", checks, errors);
    if (errors != 0 || checks < 500) begin
      $fatal(1, "tb_regs: FAIL");
    end
    $display("PASS");
    $finish;
  end

endmodule
