// ============================================================================
// skw_tb_pkg.sv : scenario replay and log recording classes
// ============================================================================

// Several small classes share this package file.
/* verilator lint_off DECLFILENAME */
package skw_tb_pkg;

  // ==========================================================================
  // Shared types
  // ==========================================================================

  localparam int unsigned ApbWaitLimit = 64;
  localparam int MaxLanes = 16;
  localparam int MaxWidth = 14;

  typedef struct packed {
    int unsigned clock;
    logic        write;
    logic [11:0] address;
    logic [31:0] data;
    logic [3:0]  strobe;
  } apb_operation_t;

  typedef bit skip_set_t[int unsigned];

  typedef struct packed {
    logic        psel;
    logic        penable;
    logic        pwrite;
    logic [11:0] paddr;
    logic [31:0] pwdata;
    logic [3:0]  pstrb;
  } apb_request_t;

  // ==========================================================================
  // Log recorder
  // ==========================================================================

  class skw_tb_log;
    localparam int unsigned EchoLimit = 20;

    int          fd;
    int unsigned error_count;

    function bit open(input string path);
      fd = $fopen(path, "w");
      return fd != 0;
    endfunction

    function void put(input string text);
      $fwrite(fd, "%s\n", text);
    endfunction

    function void error(input int unsigned clock, input string text);
      error_count++;
      put($sformatf("e %0d %s", clock, text));
      if (error_count <= EchoLimit) $display("[skw_tb] clock %0d: %s", clock, text);
    endfunction

    function void close(input int unsigned clock);
      put($sformatf("end %0d", clock));
      $fclose(fd);
    endfunction
  endclass

  // ==========================================================================
  // Record reader
  // ==========================================================================

  // Every field of a line is kept as hexadecimal and as decimal, and each
  // record parser takes the reading it needs.
  class skw_record_reader;
    localparam int MaxFields = 40;

    int                     fd;
    int unsigned            line_number;
    string                  line;
    string                  tag;
    int                     field_count;
    logic            [63:0] hex_value   [MaxFields];
    bit                     hex_ok      [MaxFields];
    longint unsigned        dec_value   [MaxFields];
    bit                     dec_ok      [MaxFields];
    byte                    first_letter[MaxFields];
    int                     field_length[MaxFields];

    function bit open(input string path);
      line_number = 0;
      fd          = $fopen(path, "r");
      return fd != 0;
    endfunction

    function void close();
      $fclose(fd);
    endfunction

    function string where();
      return $sformatf("scenario line %0d", line_number);
    endfunction

    function bit next();
      forever begin
        line = "";
        if ($fgets(line, fd) == 0) return 0;
        line_number++;
        split();
        if (tag.len() != 0 && tag.getc(0) != "#") return 1;
      end
    endfunction

    static function bit is_space(input byte character);
      return character == " " || character == "\t" || character == "\n" || character == 8'h0d;
    endfunction

    function void split();
      int  length;
      int  position;
      int  start;
      byte character;

      length      = line.len();
      position    = 0;
      tag         = "";
      field_count = 0;

      while (position < length) begin
        character = line.getc(position);
        if (is_space(character)) begin
          position++;
          continue;
        end

        start = position;
        while (position < length && !is_space(line.getc(position))) position++;

        if (tag.len() == 0) begin
          tag = line.substr(start, position - 1);
          if (character == "#") return;
        end else begin
          convert(field_count, start, position);
          field_count++;
        end
      end
    endfunction

    function void convert(input int index, input int start, input int stop);
      byte character;
      int  digit;

      if (index >= MaxFields) return;

      hex_value[index]    = '0;
      dec_value[index]    = 0;
      hex_ok[index]       = (stop - start) <= 16;
      dec_ok[index]       = (stop - start) <= 18;
      first_letter[index] = line.getc(start);
      field_length[index] = stop - start;

      for (int position = start; position < stop; position++) begin
        character = line.getc(position);
        if (character >= "0" && character <= "9") begin
          digit = int'(character) - int'("0");
          dec_value[index] = dec_value[index] * 10 + longint'(digit);
        end else begin
          dec_ok[index] = 1'b0;
          if (character >= "a" && character <= "f") digit = int'(character) - int'("a") + 10;
          else if (character >= "A" && character <= "F") digit = int'(character) - int'("A") + 10;
          else begin
            hex_ok[index] = 1'b0;
            digit         = 0;
          end
        end
        hex_value[index] = {hex_value[index][59:0], 4'(digit)};
      end
    endfunction

    function bit is_letter(input int index, input byte letter);
      if (index >= field_count || index >= MaxFields) return 0;
      return field_length[index] == 1 && first_letter[index] == letter;
    endfunction

    function bit hex_fits(input int index, input int width);
      if (index >= field_count || index >= MaxFields) return 0;
      return hex_ok[index] && (width >= 64 || (hex_value[index] >> width) == 0);
    endfunction

    function bit dec_clock(input int index);
      if (index >= field_count || index >= MaxFields) return 0;
      return dec_ok[index] && dec_value[index] < 64'h1_0000_0000;
    endfunction
  endclass

  // ==========================================================================
  // Scenario header, APB operations and skip expectations
  // ==========================================================================

  class skw_scenario;
    apb_operation_t apb_queue     [$];
    skip_set_t      skip_expected;
    int unsigned    cycle_count;
    string          error_text;

    function string error();
      return error_text;
    endfunction

    function bit load(input string path, input int lanes, input int width);
      skw_record_reader reader;

      reader = new();
      if (!reader.open(path)) begin
        error_text = $sformatf("scenario: cannot open %s", path);
        return 0;
      end

      if (!reader.next() || reader.tag != "cfg") begin
        error_text = $sformatf("scenario: %s is not a cfg record", reader.where());
        return 0;
      end
      if (reader.field_count != 2 || !reader.dec_ok[0] || !reader.dec_ok[1]) begin
        error_text = $sformatf("scenario: malformed cfg record at %s", reader.where());
        return 0;
      end
      if (reader.dec_value[0] != longint'(lanes) || reader.dec_value[1] != longint'(width)) begin
        error_text = $sformatf("scenario: cfg differs from the build M=%0d N=%0d", lanes, width);
        return 0;
      end

      cycle_count = 0;
      while (reader.next()) begin
        if (reader.tag == "c") cycle_count++;
        else if (reader.tag == "a") begin
          if (!add_apb(reader)) return 0;
        end else if (reader.tag == "k") begin
          if (reader.field_count != 1 || !reader.dec_clock(0)) begin
            error_text = $sformatf("scenario: malformed k record at %s", reader.where());
            return 0;
          end
          skip_expected[int'(reader.dec_value[0])] = 1'b1;
        end else begin
          error_text = $sformatf("scenario: unknown record '%s' at %s", reader.tag, reader.where());
          return 0;
        end
      end

      reader.close();
      return 1;
    endfunction

    function bit add_apb(input skw_record_reader reader);
      apb_operation_t operation;
      bit             well_formed;
      int             slot;

      operation = '0;
      if (reader.field_count == 5 && reader.is_letter(1, "w")) begin
        well_formed = reader.dec_clock(0) && reader.hex_fits(2, 12) && reader.hex_fits(3, 32) &&
            reader.hex_fits(4, 4);
        operation.write = 1'b1;
        operation.data = reader.hex_value[3][31:0];
        operation.strobe = reader.hex_value[4][3:0];
      end else if (reader.field_count == 3 && reader.is_letter(1, "r")) begin
        well_formed = reader.dec_clock(0) && reader.hex_fits(2, 12);
      end else begin
        well_formed = 1'b0;
      end

      if (!well_formed) begin
        error_text = $sformatf("scenario: malformed a record at %s", reader.where());
        return 0;
      end
      operation.clock = int'(reader.dec_value[0]);
      operation.address = reader.hex_value[2][11:0];

      // stable insertion by clock
      slot = apb_queue.size();
      while (slot > 0 && apb_queue[slot-1].clock > operation.clock) slot--;
      apb_queue.insert(slot, operation);
      return 1;
    endfunction
  endclass

  // ==========================================================================
  // Lane replayer
  // ==========================================================================

  typedef struct packed {
    logic                         rst_n;
    logic                         tready;
    logic [MaxLanes-1:0]          valid;
    logic [MaxLanes-1:0]          early;
    logic [MaxLanes*MaxWidth-1:0] word;
  } cycle_t;

  class skw_lane_replayer;
    skw_record_reader reader;
    int               lanes;
    int               width;
    string            error_text;

    function new(input int lane_count, input int word_width);
      lanes = lane_count;
      width = word_width;
    endfunction

    function bit open(input string path);
      reader = new();
      return reader.open(path);
    endfunction

    function string error();
      return error_text;
    endfunction

    // Returns 1 for a clock record, 0 at the end of the scenario and -1 for
    // a record that does not parse. Lane s of the word field sits at [s*N +: N].
    function int next(output cycle_t cycle);
      logic [MaxWidth-1:0] lane_word;
      bit                  well_formed;

      cycle = '0;
      forever begin
        if (!reader.next()) return 0;
        if (reader.tag == "c") break;
      end

      well_formed = reader.field_count == 4 + lanes;
      well_formed &= reader.dec_ok[0] && reader.dec_value[0] <= 1;
      well_formed &= reader.dec_ok[1] && reader.dec_value[1] <= 1;
      well_formed &= reader.hex_fits(2, lanes) && reader.hex_fits(3, lanes);
      if (!well_formed) begin
        error_text = $sformatf("scenario: malformed c record at %s", reader.where());
        return -1;
      end

      cycle.rst_n  = reader.dec_value[0][0];
      cycle.tready = reader.dec_value[1][0];
      cycle.valid  = reader.hex_value[2][MaxLanes-1:0];
      cycle.early  = reader.hex_value[3][MaxLanes-1:0];
      for (int s = lanes - 1; s >= 0; s--) begin
        if (!reader.hex_fits(4 + s, width)) begin
          error_text = $sformatf("scenario: word %0d out of range at %s", s, reader.where());
          return -1;
        end
        lane_word  = reader.hex_value[4+s][MaxWidth-1:0];
        cycle.word = (cycle.word << width) | (MaxLanes * MaxWidth)'(lane_word);
      end
      return 1;
    endfunction
  endclass

  // ==========================================================================
  // APB4 driver
  // ==========================================================================

  class skw_apb_driver;
    typedef enum {
      Idle,
      Setup,
      Access
    } phase_e;

    skw_tb_log      log;
    apb_operation_t queue       [$];
    apb_operation_t current;
    phase_e         phase;
    int unsigned    setup_clock;
    int unsigned    next_start;
    int unsigned    wait_count;

    function new(input skw_tb_log log_handle, input apb_operation_t operations[$]);
      log        = log_handle;
      queue      = operations;
      phase      = Idle;
      next_start = 0;
      wait_count = 0;
    endfunction

    function bit busy();
      return phase != Idle || queue.size() != 0;
    endfunction

    function apb_request_t drive(input int unsigned clock);
      apb_request_t request;

      if (phase == Setup) phase = Access;
      else if (phase == Idle && queue.size() != 0 && clock >= queue[0].clock &&
               clock >= next_start) begin
        current     = queue.pop_front();
        phase       = Setup;
        setup_clock = clock;
        wait_count  = 0;
      end

      request = '0;
      if (phase != Idle) begin
        request.psel    = 1'b1;
        request.penable = phase == Access;
        request.pwrite  = current.write;
        request.paddr   = current.address;
        request.pwdata  = current.write ? current.data : '0;
        request.pstrb   = current.write ? current.strobe : '0;
      end
      return request;
    endfunction

    // A wait state under reset or in the reset synchronizer is not counted,
    // because such an access is extended until the block leaves reset.
    function void sample (input int unsigned clock, input logic ready, input logic [31:0] read_data,
                          input logic slave_error, input logic in_reset);
      string text;

      if (phase != Access) return;

      if (ready) begin
        if (current.write) text = $sformatf("w %0d %0d %h", setup_clock, clock, current.address);
        else text = $sformatf("r %0d %0d %h %h", setup_clock, clock, current.address, read_data);
        log.put($sformatf("%s %0d", text, slave_error));
        phase      = Idle;
        next_start = clock + 1;
      end else if (in_reset) begin
        wait_count = 0;
      end else begin
        wait_count++;
      end
    endfunction

    function string stuck();
      if (wait_count <= ApbWaitLimit) return "";
      return $sformatf(
          "watchdog: APB access to %h of clock %0d waited over %0d clocks",
          current.address,
          current.clock,
          ApbWaitLimit
      );
    endfunction
  endclass

  // ==========================================================================
  // AXI4-Stream sink
  // ==========================================================================

  class skw_axis_sink #(
      int M = 16
  );
    skw_tb_log log;

    function new(input skw_tb_log log_handle);
      log = log_handle;
    endfunction

    function void sample (input int unsigned clock, input logic valid, input logic ready,
                          input logic [M-1:0] user, input logic [16*M-1:0] data);
      if (!valid) return;
      $fwrite(log.fd, "b %0d %0d %h", clock, ready, user);
      for (int p = 0; p < M; p++) $fwrite(log.fd, " %h", data[16*p+:16]);
      $fwrite(log.fd, "\n");
    endfunction
  endclass

  // ==========================================================================
  // Divider model
  // ==========================================================================

  class skw_divider_model;
    skw_tb_log log;
    skip_set_t expected;

    function new(input skw_tb_log log_handle, input skip_set_t skip_expected);
      log      = log_handle;
      expected = skip_expected;
    endfunction

    function void sample (input int unsigned clock, input logic skip);
      bit wanted;

      wanted = expected.exists(clock);
      if (skip) log.put($sformatf("s %0d", clock));
      if (skip && !wanted) log.error(clock, "divider: skip request without a k record");
      if (!skip && wanted) log.error(clock, "divider: k record without a skip request");
    endfunction

    function void finish(input int unsigned last_clock);
      foreach (expected[clock]) begin
        if (clock > last_clock) log.error(last_clock, $sformatf("divider: k record at %0d", clock));
      end
    endfunction
  endclass

  // ==========================================================================
  // Interrupt monitor
  // ==========================================================================

  class skw_irq_monitor;
    skw_tb_log log;
    bit        started;
    logic      level;

    function new(input skw_tb_log log_handle);
      log     = log_handle;
      started = 1'b0;
    endfunction

    function void sample (input int unsigned clock, input logic irq);
      if (started && irq == level) return;
      started = 1'b1;
      level   = irq;
      log.put($sformatf("i %0d %0d", clock, irq));
    endfunction
  endclass

  // ==========================================================================
  // Cycle watchdog
  // ==========================================================================

  class skw_watchdog;
    int unsigned clock_limit;

    function new(input int unsigned cycle_count, input int unsigned margin);
      clock_limit = cycle_count + margin;
    endfunction

    function string check_clock(input int unsigned clock);
      if (clock + 1 < clock_limit) return "";
      return $sformatf("watchdog: %0d clocks run with APB operations pending", clock + 1);
    endfunction
  endclass

endpackage
/* verilator lint_on DECLFILENAME */
