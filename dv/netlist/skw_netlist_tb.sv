// ============================================================================
// skw_netlist_tb.sv : netlist reset and scenario replay in Icarus
// ============================================================================

// The top-level testbench uses a parameterized class, which Icarus does not
// compile, so the replay here reads the same scenario records into plain
// arrays and writes the same log records for check.py.
`timescale 1ns / 1ps

module skw_netlist_tb #(
    parameter int M = 2,
    parameter int N = 12
);

  // verilog_format: off
  localparam int          MaxLanes           = 16;
  localparam int          MaxFields          = 24;
  localparam int          MaxOperations      = 8192;
  localparam int          MaxSkips           = 8192;
  localparam int          RequestLead        = 4;
  localparam int          ApbWaitLimit       = 64;
  localparam int unsigned ClockMargin        = 1000;
  localparam int unsigned ChecksumBasis      = 32'd2166136261;
  localparam int unsigned ChecksumPrime      = 32'd16777619;
  localparam int          ChecksumShownLimit = 4;
  localparam int          Unresolved         = (N + M - 1) / M;
  localparam int          GroupLanes         = M / 2;
  localparam int          UnknownClocks      = 8;
  localparam int          ResetClocks        = 4;
  localparam int          LaneDelay          = 6;
  localparam int          FirstFrame         = 16;
  localparam int          BeatClocks         = 48;
  localparam int          WatchdogClocks     = 2000;
  localparam int          FailureShownLimit  = 12;
  localparam logic [11:0] IdAddress          = 12'h000;
  localparam logic [31:0] IdValue            = {16'h534B, 8'(M), 8'(N)};
  // verilog_format: on

  // ==========================================================================
  // Block pins
  // ==========================================================================

  logic            clk_i;
  logic            rst_ni;
  logic [ M*N-1:0] adc_skw_word_i;
  logic [   M-1:0] adc_skw_valid_i;
  logic [   M-1:0] adc_skw_early_i;
  wire             skw_div_skip_o;
  wire  [16*M-1:0] skw_axis_tdata_o;
  wire  [   M-1:0] skw_axis_tuser_o;
  wire             skw_axis_tvalid_o;
  logic            axis_skw_tready_i;
  logic            apb_skw_psel_i;
  logic            apb_skw_penable_i;
  logic            apb_skw_pwrite_i;
  logic [    11:0] apb_skw_paddr_i;
  logic [    31:0] apb_skw_pwdata_i;
  logic [     3:0] apb_skw_pstrb_i;
  logic [     2:0] apb_skw_pprot_i;
  wire  [    31:0] skw_apb_prdata_o;
  wire             skw_apb_pready_o;
  wire             skw_apb_pslverr_o;
  wire             skw_irq_o;

  skw_top u_skw_top (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .adc_skw_word_i   (adc_skw_word_i),
      .adc_skw_valid_i  (adc_skw_valid_i),
      .adc_skw_early_i  (adc_skw_early_i),
      .skw_div_skip_o   (skw_div_skip_o),
      .skw_axis_tdata_o (skw_axis_tdata_o),
      .skw_axis_tuser_o (skw_axis_tuser_o),
      .skw_axis_tvalid_o(skw_axis_tvalid_o),
      .axis_skw_tready_i(axis_skw_tready_i),
      .apb_skw_psel_i   (apb_skw_psel_i),
      .apb_skw_penable_i(apb_skw_penable_i),
      .apb_skw_pwrite_i (apb_skw_pwrite_i),
      .apb_skw_paddr_i  (apb_skw_paddr_i),
      .apb_skw_pwdata_i (apb_skw_pwdata_i),
      .apb_skw_pstrb_i  (apb_skw_pstrb_i),
      .apb_skw_pprot_i  (apb_skw_pprot_i),
      .skw_apb_prdata_o (skw_apb_prdata_o),
      .skw_apb_pready_o (skw_apb_pready_o),
      .skw_apb_pslverr_o(skw_apb_pslverr_o),
      .skw_irq_o        (skw_irq_o)
  );

  // ==========================================================================
  // Shared pin drivers
  // ==========================================================================

  int unsigned clock;

  function automatic bit control_unknown();
    logic [4:0] control;
    control = {skw_axis_tvalid_o, skw_apb_pready_o, skw_apb_pslverr_o, skw_div_skip_o, skw_irq_o};
    return (^control) === 1'bx;
  endfunction

  task automatic drive_apb_idle();
    apb_skw_psel_i    = 1'b0;
    apb_skw_penable_i = 1'b0;
    apb_skw_pwrite_i  = 1'b0;
    apb_skw_paddr_i   = '0;
    apb_skw_pwdata_i  = '0;
    apb_skw_pstrb_i   = '0;
    apb_skw_pprot_i   = '0;
  endtask

  task automatic drive_idle();
    adc_skw_word_i    = '0;
    adc_skw_valid_i   = '0;
    adc_skw_early_i   = '0;
    axis_skw_tready_i = 1'b1;
    drive_apb_idle();
  endtask

  // ==========================================================================
  // Log records
  // ==========================================================================

  integer      log_fd;
  int unsigned error_count;

  task automatic log_error(input int unsigned clock, input string text);
    error_count++;
    $fwrite(log_fd, "e %0d %s\n", clock, text);
    if (error_count <= 20) $display("[skw_netlist_tb] clock %0d: %s", clock, text);
  endtask

  // ==========================================================================
  // Scenario line fields
  // ==========================================================================

  string line;
  string tag;
  int    field_count;
  string field[MaxFields];

  function automatic bit is_space(input byte character);
    return character == " " || character == "\t" || character == "\n" || character == 8'h0d;
  endfunction

  function automatic void split_line();
    int    position;
    int    start;
    string word;

    tag         = "";
    field_count = 0;
    position    = 0;
    while (position < line.len()) begin
      if (is_space(line[position])) begin
        position++;
        continue;
      end
      start = position;
      while (position < line.len() && !is_space(line[position])) position++;
      word = line.substr(start, position - 1);
      if (tag.len() == 0) tag = word;
      else begin
        if (field_count < MaxFields) field[field_count] = word;
        field_count++;
      end
    end
  endfunction

  // Hexadecimal with an optional minus sign, or decimal. Icarus takes no
  // function outputs, so any other character clears parse_good instead.
  bit parse_good;

  function automatic longint parse_number(input string text, input int radix);
    bit     good;
    longint value;
    int     digit;
    int     start;
    bit     negative;
    byte    character;

    value    = 0;
    negative = text.len() > 0 && text[0] == "-";
    start    = negative ? 1 : 0;
    good     = text.len() > start && text.len() - start <= 16;
    for (int position = start; position < text.len(); position++) begin
      character = text[position];
      if (character >= "0" && character <= "9") digit = character - "0";
      else if (radix == 16 && character >= "a" && character <= "f") digit = character - "a" + 10;
      else if (radix == 16 && character >= "A" && character <= "F") digit = character - "A" + 10;
      else digit = radix;
      if (digit >= radix) good = 1'b0;
      value = value * radix + digit;
    end
    parse_good &= good;
    return negative ? -value : value;
  endfunction

  // ==========================================================================
  // Scenario header and APB operations
  // ==========================================================================

  int unsigned        cycle_count;
  int                 fraction;
  int                 operation_count;
  int unsigned        operation_clock  [MaxOperations];
  bit                 operation_write  [MaxOperations];
  logic        [11:0] operation_address[MaxOperations];
  logic        [31:0] operation_data   [MaxOperations];
  logic        [ 3:0] operation_strobe [MaxOperations];
  int                 skip_count;
  int unsigned        skip_clock       [     MaxSkips];

  // Operations are kept in clock order, operations of one clock in file order.
  function automatic void add_operation(input bit write, input longint clock, input longint address,
                                        input longint data, input longint strobe);
    int slot;

    slot = operation_count;
    while (slot > 0 && operation_clock[slot-1] > clock) begin
      operation_clock[slot]   = operation_clock[slot-1];
      operation_write[slot]   = operation_write[slot-1];
      operation_address[slot] = operation_address[slot-1];
      operation_data[slot]    = operation_data[slot-1];
      operation_strobe[slot]  = operation_strobe[slot-1];
      slot--;
    end
    operation_clock[slot]   = clock;
    operation_write[slot]   = write;
    operation_address[slot] = address;
    operation_data[slot]    = data;
    operation_strobe[slot]  = strobe;
    operation_count++;
  endfunction

  // Lane faults and divider faults need the behavioural array of the
  // top-level testbench, so a scenario with them is refused.
  function automatic string load_scenario(input string path);
    integer fd;
    bit     good;
    longint number[4];

    fd = $fopen(path, "r");
    if (fd == 0) return $sformatf("scenario: cannot open %s", path);
    cycle_count     = 0;
    operation_count = 0;
    skip_count      = 0;

    line            = "";
    void'($fgets(line, fd));
    split_line();
    parse_good = 1'b1;
    good       = tag == "cfg" && field_count == 3;
    for (int index = 0; index < 3 && good; index++) number[index] = parse_number(field[index], 10);
    if (!good || !parse_good) return "scenario: malformed cfg record";
    if (number[0] != M || number[1] != N)
      return $sformatf("scenario: cfg differs from the netlist M=%0d N=%0d", M, N);
    fraction = number[2];
    if (fraction < 1 || fraction > 16) return "scenario: malformed cfg record";

    forever begin
      line = "";
      if ($fgets(line, fd) == 0) break;
      if (line.len() > 1 && line[0] == "c" && line[1] == " ") begin
        cycle_count++;
        continue;
      end
      split_line();
      if (tag.len() == 0 || tag[0] == "#") continue;
      if (tag == "a") begin
        parse_good = 1'b1;
        good       = field_count == 3 && field[1] == "r" || field_count == 5 && field[1] == "w";
        number[0]  = parse_number(field[0], 10);
        number[1]  = parse_number(field[2], 16);
        number[2]  = 0;
        number[3]  = 0;
        if (field_count == 5) begin
          number[2] = parse_number(field[3], 16);
          number[3] = parse_number(field[4], 16);
        end
        good &= parse_good && number[1] >= 0 && number[1] < 4096;
        good &= number[2] >= 0 && number[2] < 64'h1_0000_0000 && number[3] >= 0 && number[3] < 16;
        if (!good || operation_count == MaxOperations) return "scenario: malformed a record";
        add_operation(field_count == 5, number[0], number[1], number[2], number[3]);
      end else if (tag == "k") begin
        parse_good = 1'b1;
        number[0]  = parse_number(field[0], 10);
        if (field_count != 1 || !parse_good || skip_count == MaxSkips)
          return "scenario: malformed k record";
        skip_clock[skip_count] = number[0];
        skip_count++;
      end else if (tag == "f" || tag == "d") begin
        return $sformatf("scenario: %s records need the behavioural array, not replayed here", tag);
      end else begin
        return $sformatf("scenario: unknown record '%s'", tag);
      end
    end
    $fclose(fd);
    return "";
  endfunction

  function automatic bit skip_expected(input int unsigned clock);
    for (int index = 0; index < skip_count; index++) if (skip_clock[index] == clock) return 1'b1;
    return 1'b0;
  endfunction

  // ==========================================================================
  // Clock records
  // ==========================================================================

  integer        record_fd;
  logic          record_rst_n;
  logic          record_tready;
  bit            record_known;
  bit            record_sampled;
  int            record_rotation;
  longint        record_value    [MaxLanes];
  logic   [31:0] record_checksum;

  // Returns 1 for a clock record, 0 at the end and -1 for a malformed one
  function automatic int next_record();
    bit     good;
    longint number;

    record_known   = 1'b0;
    record_sampled = 1'b0;
    forever begin
      line = "";
      if ($fgets(line, record_fd) == 0) return 0;
      split_line();
      if (tag == "c") break;
    end

    parse_good = 1'b1;
    good       = field_count == 4 + M;
    if (!good) return -1;

    number = parse_number(field[0], 16);
    good &= number >= 0 && number <= 1;
    record_rst_n = number[0];
    number       = parse_number(field[1], 16);
    good &= number >= 0 && number <= 1;
    record_tready = number[0];
    if (field[2] != "-") begin
      record_rotation = parse_number(field[2], 16);
      good &= record_rotation >= 0 && record_rotation < M;
      record_sampled = 1'b1;
    end
    number = parse_number(field[3+M], 16);
    good &= number >= 0 && number < 64'h1_0000_0000;
    record_checksum = number[31:0];
    for (int p = 0; p < M; p++) begin
      record_value[p] = parse_number(field[3+p], 16);
      good &= record_value[p] >= -(64'sd1 <<< 31) && record_value[p] < (64'sd1 <<< 31);
    end
    if (!good || !parse_good) return -1;
    record_known = 1'b1;
    return 1;
  endfunction

  // ==========================================================================
  // Ring divider
  // ==========================================================================

  int                     divider_rotation;
  logic [RequestLead-1:0] divider_pending;
  bit                     divider_terminated;

  // A request in clock c makes the frame of clock c + 4 a skip frame.
  task automatic divider_advance(input logic rst_n);
    if (!rst_n) begin
      divider_pending    = '0;
      divider_rotation   = 0;
      divider_terminated = 1'b0;
    end else begin
      if (divider_pending[RequestLead-1]) divider_rotation = (divider_rotation + 1) % M;
      divider_terminated = divider_pending[RequestLead-2];
    end
  endtask

  task automatic divider_sample(input int unsigned clock, input logic rst_n, input logic skip);
    bit wanted;

    wanted = skip_expected(clock);
    if (skip === 1'b1) $fwrite(log_fd, "s %0d\n", clock);
    if (skip === 1'b1 && !wanted) log_error(clock, "divider: skip request without a k record");
    if (skip === 1'b0 && wanted) log_error(clock, "divider: k record without a skip request");
    divider_pending = {divider_pending[RequestLead-2:0], skip === 1'b1 && rst_n};
  endtask

  // ==========================================================================
  // Sub-ADC array
  // ==========================================================================

  logic        [MaxLanes-1:0]       held_valid;
  logic        [MaxLanes-1:0]       held_early;
  logic        [MaxLanes-1:0][13:0] held_word;
  logic        [MaxLanes-1:0]       lane_valid;
  logic        [MaxLanes-1:0]       lane_early;
  logic        [MaxLanes-1:0][13:0] lane_word;
  int unsigned                      checksum_errors;
  bit                               rotation_wrong;
  bit                               collision;

  // Round half up to the LSB, then clip to the N-bit range
  function automatic logic [13:0] quantize(input longint value);
    longint code;
    longint limit;

    limit = 64'sd1 <<< (N - 1);
    code  = (value + (64'sd1 <<< (fraction - 1))) >>> fraction;
    if (code < -limit) code = -limit;
    if (code > limit - 1) code = limit - 1;
    return code[13:0];
  endfunction

  function automatic logic [31:0] checksum();
    logic [31:0] digest;
    logic [15:0] lane_value;

    digest = ChecksumBasis;
    for (int s = 0; s < M; s++) begin
      lane_value = {lane_valid[s], lane_early[s], lane_word[s]};
      lane_value &= {2'b11, 14'((1 << N) - 1)};
      digest = (digest ^ 32'(lane_value)) * ChecksumPrime;
    end
    return digest;
  endfunction

  // Lanes of this clock: group 0 of the frame sampled now and group 1 of the
  // frame sampled one clock earlier
  task automatic array_present(input int unsigned clock, input logic rst_n);
    logic [MaxLanes-1:0]       next_valid;
    logic [MaxLanes-1:0]       next_early;
    logic [MaxLanes-1:0][13:0] next_word;
    logic [        13:0]       code;
    bit                        terminated;
    int                        lane;
    logic [        31:0]       digest;
    logic [        13:0]       word;

    lane_valid = rst_n ? held_valid : '0;
    lane_early = rst_n ? held_early : '0;
    lane_word  = rst_n ? held_word : '0;
    next_valid = '0;
    next_early = '0;
    next_word  = '0;

    if (rst_n && record_sampled) begin
      if (divider_rotation != record_rotation && !rotation_wrong)
        log_error(clock, $sformatf(
                  "array: divider at rotation %0d, input written for rotation %0d",
                  divider_rotation,
                  record_rotation
                  ));
      rotation_wrong = divider_rotation != record_rotation;
      for (int p = 0; p < M; p++) begin
        lane       = (p + divider_rotation) % M;
        terminated = divider_terminated && p != 0;
        code       = quantize(record_value[p]);
        if (terminated) code &= ~14'((1 << Unresolved) - 1);
        if (lane < GroupLanes ? lane_valid[lane] : next_valid[lane]) begin
          log_error(clock, $sformatf("array: two words for lane %0d in one clock", lane));
          collision = 1'b1;
        end
        if (lane < GroupLanes) begin
          lane_valid[lane] = 1'b1;
          lane_early[lane] = terminated;
          lane_word[lane]  = code;
        end else begin
          next_valid[lane] = 1'b1;
          next_early[lane] = terminated;
          next_word[lane]  = code;
        end
      end
    end
    held_valid = next_valid;
    held_early = next_early;
    held_word  = next_word;

    // no word in reset, and an idle lane drives zero
    if (!rst_n) lane_valid = '0;
    lane_early &= lane_valid;
    for (int s = 0; s < MaxLanes; s++) if (!lane_valid[s]) lane_word[s] = '0;

    if (record_known) begin
      digest = checksum();
      if (digest != record_checksum) begin
        checksum_errors++;
        if (checksum_errors <= ChecksumShownLimit)
          log_error(
              clock, $sformatf(
              "array: lane checksum %h differs from the scenario's %h", digest, record_checksum));
      end
    end

    adc_skw_valid_i = lane_valid[M-1:0];
    adc_skw_early_i = lane_early[M-1:0];
    for (int s = 0; s < M; s++) begin
      word                   = lane_word[s];
      adc_skw_word_i[s*N+:N] = word[N-1:0];
    end
  endtask

  // ==========================================================================
  // APB4 driver
  // ==========================================================================

  typedef enum {
    ApbIdle,
    ApbSetup,
    ApbAccess
  } apb_phase_e;

  apb_phase_e  apb_phase;
  int          apb_next_operation;
  int          apb_current;
  int unsigned apb_setup_clock;
  int unsigned apb_next_start;
  int unsigned apb_wait_count;

  function automatic bit apb_busy();
    return apb_phase != ApbIdle || apb_next_operation < operation_count;
  endfunction

  task automatic apb_drive(input int unsigned clock);
    if (apb_phase == ApbSetup) apb_phase = ApbAccess;
    else if (apb_phase == ApbIdle && apb_next_operation < operation_count &&
             clock >= operation_clock[apb_next_operation] && clock >= apb_next_start) begin
      apb_current = apb_next_operation;
      apb_next_operation++;
      apb_phase       = ApbSetup;
      apb_setup_clock = clock;
      apb_wait_count  = 0;
    end

    drive_apb_idle();
    if (apb_phase != ApbIdle) begin
      apb_skw_psel_i    = 1'b1;
      apb_skw_penable_i = apb_phase == ApbAccess;
      apb_skw_pwrite_i  = operation_write[apb_current];
      apb_skw_paddr_i   = operation_address[apb_current];
      if (operation_write[apb_current]) begin
        apb_skw_pwdata_i = operation_data[apb_current];
        apb_skw_pstrb_i  = operation_strobe[apb_current];
      end
    end
  endtask

  // A wait state under reset or in the reset synchronizer is not counted,
  // because such an access is extended until the block leaves reset.
  task automatic apb_sample(input int unsigned clock, input bit in_reset);
    if (apb_phase != ApbAccess) return;
    if (skw_apb_pready_o === 1'b1) begin
      if (operation_write[apb_current])
        $fwrite(
            log_fd,
            "w %0d %0d %h %0d %h\n",
            apb_setup_clock,
            clock,
            operation_address[apb_current],
            skw_apb_pslverr_o,
            skw_apb_prdata_o
        );
      else
        $fwrite(
            log_fd,
            "r %0d %0d %h %h %0d\n",
            apb_setup_clock,
            clock,
            operation_address[apb_current],
            skw_apb_prdata_o,
            skw_apb_pslverr_o
        );
      if ((^{skw_apb_prdata_o, skw_apb_pslverr_o}) === 1'bx)
        log_error(clock, "netlist: PRDATA or PSLVERR unknown in a completing clock");
      apb_phase      = ApbIdle;
      apb_next_start = clock + 1;
    end else if (in_reset) begin
      apb_wait_count = 0;
    end else begin
      apb_wait_count++;
    end
  endtask

  // ==========================================================================
  // Stream, interrupt and unknown outputs
  // ==========================================================================

  bit   irq_started;
  logic irq_level;

  task automatic sample_outputs(input int unsigned clock);
    if (control_unknown())
      log_error(clock, $sformatf(
                "netlist: control output unknown (tvalid %b pready %b pslverr %b skip %b irq %b)",
                skw_axis_tvalid_o,
                skw_apb_pready_o,
                skw_apb_pslverr_o,
                skw_div_skip_o,
                skw_irq_o
                ));

    if (skw_axis_tvalid_o === 1'b1) begin
      if ((^{skw_axis_tuser_o, skw_axis_tdata_o}) === 1'bx)
        log_error(clock, "netlist: TDATA or TUSER unknown in a beat");
      $fwrite(log_fd, "b %0d %0d %h", clock, axis_skw_tready_i, skw_axis_tuser_o);
      for (int p = 0; p < M; p++) $fwrite(log_fd, " %h", skw_axis_tdata_o[16*p+:16]);
      $fwrite(log_fd, "\n");
    end

    if (!irq_started || skw_irq_o !== irq_level) begin
      irq_started = 1'b1;
      irq_level   = skw_irq_o;
      $fwrite(log_fd, "i %0d %0d\n", clock, skw_irq_o);
    end
  endtask

  // ==========================================================================
  // Replay clock loop
  // ==========================================================================

  // Clock c runs from edge c-1 to edge c. Its record is applied at time
  // 10c+1, its outputs are sampled at 10c+4 and edge c falls at 10c+5.
  task automatic replay_scenario();
    string             scenario_path;
    string             log_path;
    string             problem;
    int                status;
    bit                have_record;
    bit                stop;
    int unsigned       last_clock;
    logic        [1:0] reset_recent;
    logic              rst_n;
    logic              tready;

    clk_i = 1'b0;
    if (!$value$plusargs("scenario=%s", scenario_path)) $fatal(1, "+scenario=<file> missing");
    if (!$value$plusargs("log=%s", log_path)) $fatal(1, "+log=<file> missing");
    log_fd = $fopen(log_path, "w");
    if (log_fd == 0) $fatal(1, "cannot write %s", log_path);

    error_count        = 0;
    checksum_errors    = 0;
    rotation_wrong     = 1'b0;
    collision          = 1'b0;
    held_valid         = '0;
    held_early         = '0;
    held_word          = '0;
    divider_pending    = '0;
    divider_rotation   = 0;
    divider_terminated = 1'b0;
    apb_phase          = ApbIdle;
    apb_next_operation = 0;
    apb_next_start     = 0;
    apb_wait_count     = 0;
    irq_started        = 1'b0;
    stop               = 1'b0;

    problem            = load_scenario(scenario_path);
    if (problem.len() != 0) begin
      log_error(0, problem);
      stop = 1'b1;
    end
    record_fd   = stop ? 0 : $fopen(scenario_path, "r");
    have_record = 1'b0;
    if (!stop) begin
      status = next_record();
      if (status <= 0) begin
        log_error(0, status < 0 ? "scenario: malformed c record" : "scenario: no c record");
        stop = 1'b1;
      end
      have_record = status > 0;
    end
    rst_n  = record_rst_n;
    tready = record_tready;

    // pins idle with reset released, so that a reset in record 0 has a
    // falling edge to act on
    rst_ni = 1'b1;
    drive_idle();
    axis_skw_tready_i = 1'b0;

    // one edge under reset before clock 0, as in the top-level testbench
    if (have_record && !rst_n) begin
      #1 rst_ni = 1'b0;
      #1 clk_i = 1'b1;
      #1 clk_i = 1'b0;
    end

    clock        = 0;
    last_clock   = 0;
    reset_recent = 2'b00;
    while (!stop) begin
      #1;
      divider_advance(rst_n);
      array_present(clock, rst_n);
      rst_ni            = rst_n;
      axis_skw_tready_i = tready;
      apb_drive(clock);

      // outputs of this clock
      #3;
      sample_outputs(clock);
      apb_sample(clock, !rst_ni || (|reset_recent));
      divider_sample(clock, rst_ni, skw_div_skip_o);
      last_clock = clock;
      if (apb_wait_count > ApbWaitLimit) begin
        log_error(clock, $sformatf(
                  "watchdog: APB access of clock %0d waited over %0d clocks",
                  apb_setup_clock,
                  ApbWaitLimit
                  ));
        stop = 1'b1;
      end
      if (collision) stop = 1'b1;

      // edge
      #1 clk_i = 1'b1;
      reset_recent = {reset_recent[0], !rst_ni};
      #5 clk_i = 1'b0;

      // next record; past the last one the pins hold and the array is idle
      // while APB operations remain
      if (have_record) begin
        status = next_record();
        if (status < 0) begin
          log_error(clock, "scenario: malformed c record");
          stop = 1'b1;
        end
        have_record = status > 0;
        if (have_record) begin
          rst_n  = record_rst_n;
          tready = record_tready;
        end
      end
      if (!stop && !have_record) begin
        if (!apb_busy()) stop = 1'b1;
        else if (clock + 1 >= cycle_count + ClockMargin) begin
          log_error(clock, $sformatf(
                    "watchdog: %0d clocks run with APB operations pending", clock + 1));
          stop = 1'b1;
        end
      end
      clock++;
    end

    for (int index = 0; index < skip_count; index++)
      if (skip_clock[index] > last_clock)
        log_error(last_clock, $sformatf("divider: k record at %0d", skip_clock[index]));
    if (checksum_errors > ChecksumShownLimit)
      log_error(last_clock, $sformatf(
                "array: %0d clocks with a lane checksum that differs", checksum_errors));
    $fwrite(log_fd, "end %0d\n", last_clock);
    $fclose(log_fd);
    $display("replay: %0d clocks, %0d testbench errors", last_clock + 1, error_count);
  endtask

  // ==========================================================================
  // Reset failures and notes
  // ==========================================================================

  int unsigned failures;
  int unsigned data_unknown_idle;
  int unsigned prdata_unknown_idle;
  int unsigned unknown_before_reset;

  task automatic fail(input int unsigned clock, input string text);
    failures++;
    if (failures <= FailureShownLimit) $display("clock %0d: %s", clock, text);
  endtask

  // latency of the configuration, from the checker's table of the specification
  function automatic int latency_of();
    int latency;
    if (!$value$plusargs("latency=%d", latency)) return -1;
    return latency;
  endfunction

  // ==========================================================================
  // Reset pin drivers
  // ==========================================================================

  task automatic drive_unknown();
    rst_ni            = 1'bx;
    adc_skw_word_i    = 'x;
    adc_skw_valid_i   = 'x;
    adc_skw_early_i   = 'x;
    axis_skw_tready_i = 1'bx;
    apb_skw_psel_i    = 1'bx;
    apb_skw_penable_i = 1'bx;
    apb_skw_pwrite_i  = 1'bx;
    apb_skw_paddr_i   = 'x;
    apb_skw_pwdata_i  = 'x;
    apb_skw_pstrb_i   = 'x;
    apb_skw_pprot_i   = 'x;
  endtask

  // every lane carries a word in every clock from lock on
  task automatic drive_lanes(input int unsigned clock);
    adc_skw_valid_i = '1;
    adc_skw_early_i = '0;
    for (int s = 0; s < M; s++) adc_skw_word_i[s*N+:N] = N'((clock * 37 + s * 11) * 13);
  endtask

  // read of ID: setup phase, then access phase until PREADY
  task automatic drive_read(input bit setup, input bit access);
    apb_skw_psel_i    = setup || access;
    apb_skw_penable_i = access;
    apb_skw_pwrite_i  = 1'b0;
    apb_skw_paddr_i   = IdAddress;
  endtask

  // ==========================================================================
  // Reset output checks
  // ==========================================================================

  task automatic check_low_in_reset(input int unsigned clock);
    if (skw_apb_pready_o !== 1'b0)
      fail(clock, $sformatf("PREADY %b in reset, 0 expected", skw_apb_pready_o));
    if (skw_axis_tvalid_o !== 1'b0)
      fail(clock, $sformatf("TVALID %b in reset, 0 expected", skw_axis_tvalid_o));
    if (skw_div_skip_o !== 1'b0)
      fail(clock, $sformatf("skip request %b in reset, 0 expected", skw_div_skip_o));
    if (skw_irq_o !== 1'b0) fail(clock, $sformatf("interrupt %b in reset, 0 expected", skw_irq_o));
  endtask

  task automatic check_known(input int unsigned clock);
    if (control_unknown())
      fail(clock, $sformatf(
           "control output unknown (tvalid %b pready %b pslverr %b skip %b irq %b)",
           skw_axis_tvalid_o,
           skw_apb_pready_o,
           skw_apb_pslverr_o,
           skw_div_skip_o,
           skw_irq_o
           ));
    if (skw_axis_tvalid_o === 1'b1 && (^{skw_axis_tuser_o, skw_axis_tdata_o}) === 1'bx)
      fail(clock, $sformatf(
           "TDATA %h TUSER %b unknown in a beat", skw_axis_tdata_o, skw_axis_tuser_o));
    if (skw_axis_tvalid_o === 1'b0 && (^{skw_axis_tuser_o, skw_axis_tdata_o}) === 1'bx)
      data_unknown_idle++;
  endtask

  // a read ending in this clock returns ID without PSLVERR, and no other
  // clock of the access has PREADY high
  task automatic check_read(input int unsigned clock, input bit ending);
    if (!ending) begin
      if (skw_apb_pready_o !== 1'b0)
        fail(clock, "PREADY high before the expected completing clock");
      if ((^skw_apb_prdata_o) === 1'bx) prdata_unknown_idle++;
      return;
    end
    if (skw_apb_pready_o !== 1'b1)
      fail(clock, $sformatf("PREADY %b, read of ID expected to complete", skw_apb_pready_o));
    if (skw_apb_prdata_o !== IdValue)
      fail(clock, $sformatf("PRDATA %h, ID %h expected", skw_apb_prdata_o, IdValue));
    if (skw_apb_pslverr_o !== 1'b0)
      fail(clock, $sformatf("PSLVERR %b on a read of ID", skw_apb_pslverr_o));
  endtask

  // TVALID is low until frame 16 of the lock is presented and high after it
  // while TREADY stays high
  task automatic check_stream(input int unsigned clock, input int unsigned first_beat);
    if (clock < first_beat && skw_axis_tvalid_o !== 1'b0)
      fail(clock, $sformatf(
           "TVALID %b before frame %0d reaches the output in clock %0d",
           skw_axis_tvalid_o,
           FirstFrame,
           first_beat
           ));
    if (clock >= first_beat && skw_axis_tvalid_o !== 1'b1)
      fail(clock, $sformatf(
           "TVALID %b, beats expected from clock %0d", skw_axis_tvalid_o, first_beat));
  endtask

  // ==========================================================================
  // Reset sequence
  // ==========================================================================

  // from the sample time of a clock to the input time of the next
  task automatic next_clock();
    #1 clk_i = 1'b1;
    #5 clk_i = 1'b0;
    clock++;
    #1;
  endtask

  // Release away from the edge. The block stays in reset until the second
  // edge at which rst_ni is high, so the first clock out of reset is two
  // clocks on. A read set up in that clock, or held from reset, completes in
  // the clock after it.
  task automatic release_and_run(input bit read_held, input int latency);
    int unsigned first_out;
    int unsigned lock_clock;
    int unsigned first_beat;
    int unsigned stop_clock;

    rst_ni     = 1'b1;
    first_out  = clock + 2;
    lock_clock = first_out + LaneDelay;
    first_beat = lock_clock + FirstFrame + latency;
    stop_clock = first_beat + BeatClocks;
    while (clock < stop_clock) begin
      #3;
      if (clock < first_out) check_low_in_reset(clock);
      else check_known(clock);
      if ((read_held || clock >= first_out) && clock <= first_out + 1)
        check_read(clock, clock == first_out + 1);
      if (clock >= first_out) check_stream(clock, first_beat);
      next_clock();
      if (read_held) drive_read(1'b0, clock <= first_out + 1);
      else drive_read(clock == first_out, clock == first_out + 1);
      if (clock >= lock_clock) drive_lanes(clock);
    end
  endtask

  // Inputs change at 10c+1, an asynchronous reset at 10c+2, outputs are
  // sampled at 10c+4 and edge c, which ends clock c, falls at 10c+5.
  task automatic reset_from_unknown();
    int unsigned release_clock;
    int          latency;

    failures             = 0;
    data_unknown_idle    = 0;
    prdata_unknown_idle  = 0;
    unknown_before_reset = 0;
    latency              = latency_of();
    if (latency < 0) begin
      $display("FAIL reset: no +latency given for M=%0d N=%0d", M, N);
      return;
    end

    clk_i = 1'b0;
    clock = 0;
    #1;

    // every input unknown with the clock running
    drive_unknown();
    repeat (UnknownClocks) begin
      #3;
      if (control_unknown()) unknown_before_reset++;
      next_clock();
    end

    // the outputs must start unknown, or the run does not test a reset from
    // unknown state
    if (unknown_before_reset == 0) fail(clock, "no control output unknown before the first reset");

    // reset from unknown state, inputs idle
    drive_idle();
    #1 rst_ni = 1'b0;
    #2;
    check_low_in_reset(clock);
    next_clock();
    release_clock = clock + ResetClocks;
    while (clock < release_clock) begin
      #3;
      check_low_in_reset(clock);
      next_clock();
    end

    release_and_run(1'b0, latency);

    // Reset in mid-traffic with a read set up under reset, which waits until
    // the clock after the first clock out of reset
    drive_idle();
    #1 rst_ni = 1'b0;
    #2;
    check_low_in_reset(clock);
    next_clock();
    drive_read(1'b1, 1'b0);
    release_clock = clock + ResetClocks;
    while (clock < release_clock) begin
      #3;
      check_low_in_reset(clock);
      next_clock();
      drive_read(1'b0, 1'b1);
    end

    release_and_run(1'b1, latency);

    if (data_unknown_idle != 0)
      $display("note: TDATA or TUSER unknown in %0d clocks with TVALID low", data_unknown_idle);
    if (prdata_unknown_idle != 0)
      $display(
          "note: PRDATA unknown in %0d clocks of a read before its completing clock",
          prdata_unknown_idle
      );
    if (failures == 0) $display("PASS reset from unknown state, %0d clocks", clock);
    else $display("FAIL reset from unknown state: %0d checks failed", failures);
  endtask

  // ==========================================================================
  // Check selection
  // ==========================================================================

  string check_name;

  // +check=reset, or +check=replay with +scenario=<file> and +log=<file>
  initial begin : check_select
    if (!$value$plusargs("check=%s", check_name)) check_name = "";
    if (check_name == "reset") reset_from_unknown();
    else if (check_name == "replay") replay_scenario();
    else $display("FAIL check '%s' unknown, +check=reset or +check=replay expected", check_name);
    $finish;
  end

  // A replay runs as long as its scenario and has its own limits, so the
  // watchdog cuts off the reset check only.
  initial begin : watchdog
    #(WatchdogClocks * 10);
    if (check_name == "reset") begin
      $display("FAIL reset from unknown state: watchdog after %0d clocks", WatchdogClocks);
      $finish;
    end
  end

endmodule
