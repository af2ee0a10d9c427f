// ============================================================================
// skw_tb_pkg.sv : scenario reading and log recording classes
// ============================================================================

// Several small classes share this package file.
/* verilator lint_off DECLFILENAME */
package skw_tb_pkg;

  // ==========================================================================
  // Shared types
  // ==========================================================================

  // verilog_format: off
  localparam int unsigned ApbWaitLimit = 64;
  localparam int          MaxLanes     = 16;
  localparam int          MaxWidth     = 14;
  localparam int          ValueWidth   = 32;
  // verilog_format: on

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

  typedef enum logic [2:0] {
    FaultMissing,
    FaultLate,
    FaultFlag,
    FaultSpurious,
    FaultSilent
  } lane_fault_e;

  typedef struct packed {
    lane_fault_e         kind;
    logic [3:0]          lane;
    int unsigned         clock;
    int unsigned         stop_clock;
    logic [MaxWidth-1:0] word;
  } lane_fault_t;

  // Input of the frame that the array samples in a clock, written for a
  // rotation, and the checksum of the lanes the array must present
  typedef struct packed {
    logic                                known;
    logic                                sampled;
    logic [3:0]                          rotation;
    logic [MaxLanes-1:0][ValueWidth-1:0] value;
    logic [31:0]                         checksum;
  } array_input_t;

  typedef struct packed {
    logic         rst_n;
    logic         tready;
    array_input_t array;
  } clock_record_t;

  typedef struct packed {
    logic [MaxLanes-1:0]               valid;
    logic [MaxLanes-1:0]               early;
    logic [MaxLanes-1:0][MaxWidth-1:0] word;
  } lane_set_t;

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

  // A line is split into field boundaries only, and each record parser
  // converts the fields it needs.
  class skw_record_reader;
    localparam int MaxFields = 40;

    int                 fd;
    int unsigned        line_number;
    string              line;
    string              tag;
    int                 field_count;
    int                 field_start         [MaxFields];
    int                 field_stop          [MaxFields];
    logic        [63:0] number;
    bit                 split_clock_records;

    function bit open(input string path);
      line_number         = 0;
      split_clock_records = 1'b1;
      fd                  = $fopen(path, "r");
      return fd != 0;
    endfunction

    function void close();
      $fclose(fd);
    endfunction

    function string where();
      return $sformatf("scenario line %0d", line_number);
    endfunction

    // A pass that only counts clock records leaves their fields unsplit.
    function bit next();
      forever begin
        line = "";
        if ($fgets(line, fd) == 0) return 0;
        line_number++;
        if (!split_clock_records && line.len() > 1 && line.substr(0, 1) == "c ") begin
          tag         = "c";
          field_count = 0;
          return 1;
        end
        split();
        if (tag.len() != 0 && tag.getc(0) != "#") return 1;
      end
    endfunction

    static function bit is_space(input byte character);
      return character == " " || character == "\t" || character == "\n" || character == 8'h0d;
    endfunction

    function void split();
      int length;
      int position;
      int start;

      length      = line.len();
      position    = 0;
      tag         = "";
      field_count = 0;

      while (position < length) begin
        if (is_space(line.getc(position))) begin
          position++;
          continue;
        end

        start = position;
        while (position < length && !is_space(line.getc(position))) position++;

        if (tag.len() == 0) begin
          tag = line.substr(start, position - 1);
          if (tag.getc(0) == "#") return;
        end else begin
          if (field_count < MaxFields) begin
            field_start[field_count] = start;
            field_stop[field_count]  = position;
          end
          field_count++;
        end
      end
    endfunction

    function bit present(input int index);
      return index < field_count && index < MaxFields;
    endfunction

    // Hexadecimal digits of [start, stop) holding at most width bits, into
    // number
    function bit hex_span(input int start, input int stop, input int width);
      byte        character;
      logic [3:0] digit;

      number = '0;
      if (stop <= start || stop - start > 16) return 0;
      for (int position = start; position < stop; position++) begin
        character = line.getc(position);
        if (character >= "0" && character <= "9") digit = 4'(character - 8'h30);
        else if (character >= "a" && character <= "f") digit = 4'(character - 8'h57);
        else if (character >= "A" && character <= "F") digit = 4'(character - 8'h37);
        else return 0;
        number = {number[59:0], digit};
      end
      return width >= 64 || (number >> width) == 0;
    endfunction

    function bit hex(input int index, input int width);
      number = '0;
      if (!present(index)) return 0;
      return hex_span(field_start[index], field_stop[index], width);
    endfunction

    // Hexadecimal field with an optional minus sign, inside the input width
    function bit signed_hex(input int index, output logic signed [ValueWidth-1:0] value);
      bit negative;

      value = '0;
      if (!present(index)) return 0;
      negative = line.getc(field_start[index]) == "-";
      if (!hex_span(field_start[index] + int'(negative), field_stop[index], ValueWidth - 1))
        return 0;
      value = negative ? -number[ValueWidth-1:0] : number[ValueWidth-1:0];
      return 1;
    endfunction

    // Decimal field below 2^32
    function bit decimal(input int index, output int unsigned value);
      longint unsigned total;
      byte             character;

      value = 0;
      total = 0;
      if (!present(index) || field_stop[index] - field_start[index] > 10) return 0;
      for (int position = field_start[index]; position < field_stop[index]; position++) begin
        character = line.getc(position);
        if (character < "0" || character > "9") return 0;
        total = total * 10 + 64'(character - 8'h30);
      end
      if (total >= 64'h1_0000_0000) return 0;
      value = total[31:0];
      return 1;
    endfunction

    function bit is_text(input int index, input string text);
      if (!present(index)) return 0;
      return line.substr(field_start[index], field_stop[index] - 1) == text;
    endfunction
  endclass

  // ==========================================================================
  // Scenario header, APB operations, skip expectations and faults
  // ==========================================================================

  class skw_scenario;
    apb_operation_t apb_queue     [$];
    lane_fault_t    lane_faults   [$];
    skip_set_t      skip_expected;
    skip_set_t      spontaneous;
    skip_set_t      divider_holds;
    int unsigned    cycle_count;
    int unsigned    fraction;
    string          error_text;

    function string error();
      return error_text;
    endfunction

    function bit load(input string path, input int lanes, input int width);
      skw_record_reader reader;
      int unsigned      field       [2];
      bit               well_formed;

      reader = new();
      if (!reader.open(path)) begin
        error_text = $sformatf("scenario: cannot open %s", path);
        return 0;
      end

      if (!reader.next() || reader.tag != "cfg") begin
        error_text = $sformatf("scenario: %s is not a cfg record", reader.where());
        return 0;
      end
      well_formed = reader.field_count == 3;
      well_formed &= reader.decimal(0, field[0]) && reader.decimal(1, field[1]);
      well_formed &= reader.decimal(2, fraction) && fraction >= 1 && fraction <= 16;
      if (!well_formed) begin
        error_text = $sformatf("scenario: malformed cfg record at %s", reader.where());
        return 0;
      end
      if (field[0] != lanes || field[1] != width) begin
        error_text = $sformatf("scenario: cfg differs from the build M=%0d N=%0d", lanes, width);
        return 0;
      end

      cycle_count                = 0;
      reader.split_clock_records = 1'b0;
      while (reader.next()) begin
        if (reader.tag == "c") cycle_count++;
        else if (reader.tag == "a") begin
          if (!add_apb(reader)) return 0;
        end else if (reader.tag == "k") begin
          if (reader.field_count != 1 || !reader.decimal(0, field[0])) begin
            error_text = $sformatf("scenario: malformed k record at %s", reader.where());
            return 0;
          end
          skip_expected[field[0]] = 1'b1;
        end else if (reader.tag == "f") begin
          if (!add_lane_fault(reader, lanes, width)) return 0;
        end else if (reader.tag == "d") begin
          if (reader.field_count != 2 || !reader.decimal(0, field[0])) begin
            error_text = $sformatf("scenario: malformed d record at %s", reader.where());
            return 0;
          end
          if (reader.is_text(1, "s")) spontaneous[field[0]] = 1'b1;
          else if (reader.is_text(1, "h")) divider_holds[field[0]] = 1'b1;
          else begin
            error_text = $sformatf("scenario: unknown divider fault at %s", reader.where());
            return 0;
          end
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
      well_formed = reader.decimal(0, operation.clock) && reader.hex(2, 12);
      operation.address = reader.number[11:0];
      if (reader.field_count == 5 && reader.is_text(1, "w")) begin
        operation.write = 1'b1;
        well_formed &= reader.hex(3, 32);
        operation.data = reader.number[31:0];
        well_formed &= reader.hex(4, 4);
        operation.strobe = reader.number[3:0];
      end else if (reader.field_count != 3 || !reader.is_text(1, "r")) begin
        well_formed = 1'b0;
      end

      if (!well_formed) begin
        error_text = $sformatf("scenario: malformed a record at %s", reader.where());
        return 0;
      end

      // stable insertion by clock
      slot = apb_queue.size();
      while (slot > 0 && apb_queue[slot-1].clock > operation.clock) slot--;
      apb_queue.insert(slot, operation);
      return 1;
    endfunction

    // Faults are kept in clock order, faults of one clock in file order.
    function bit add_lane_fault(input skw_record_reader reader, input int lanes, input int width);
      lane_fault_t fault;
      int unsigned lane;
      bit          well_formed;
      int          slot;

      fault       = '0;
      well_formed = reader.decimal(1, lane) && lane < lanes && reader.decimal(2, fault.clock);
      fault.lane  = 4'(lane);
      if (reader.is_text(0, "missing")) fault.kind = FaultMissing;
      else if (reader.is_text(0, "late")) fault.kind = FaultLate;
      else if (reader.is_text(0, "flag")) fault.kind = FaultFlag;
      else if (reader.is_text(0, "spurious")) fault.kind = FaultSpurious;
      else if (reader.is_text(0, "silent")) fault.kind = FaultSilent;
      else well_formed = 1'b0;

      if (fault.kind == FaultSilent) begin
        well_formed &= reader.field_count == 4 && reader.decimal(3, fault.stop_clock);
      end else if (fault.kind == FaultSpurious) begin
        well_formed &= reader.field_count == 4 && reader.hex(3, width);
        fault.word = reader.number[MaxWidth-1:0];
      end else begin
        well_formed &= reader.field_count == 3;
      end

      if (!well_formed) begin
        error_text = $sformatf("scenario: malformed f record at %s", reader.where());
        return 0;
      end

      slot = lane_faults.size();
      while (slot > 0 && lane_faults[slot-1].clock > fault.clock) slot--;
      lane_faults.insert(slot, fault);
      return 1;
    endfunction
  endclass

  // ==========================================================================
  // Clock records
  // ==========================================================================

  class skw_clock_reader;
    skw_record_reader reader;
    int               lanes;
    string            error_text;

    function new(input int lane_count);
      lanes = lane_count;
    endfunction

    function bit open(input string path);
      reader = new();
      return reader.open(path);
    endfunction

    function string error();
      return error_text;
    endfunction

    // Returns 1 for a clock record, 0 at the end of the scenario and -1 for
    // a record that does not parse. Fields are rst_n, tready, the rotation
    // or "-" where the array samples nothing, M inputs and the checksum.
    function int next(output clock_record_t record);
      bit well_formed;

      record = '0;
      forever begin
        if (!reader.next()) return 0;
        if (reader.tag == "c") break;
      end

      well_formed = reader.field_count == 4 + lanes;
      well_formed &= reader.hex(0, 1);
      record.rst_n = reader.number[0];
      well_formed &= reader.hex(1, 1);
      record.tready = reader.number[0];
      if (!reader.is_text(2, "-")) begin
        well_formed &= reader.hex(2, 4) && reader.number < 64'(lanes);
        record.array.sampled  = 1'b1;
        record.array.rotation = reader.number[3:0];
      end
      well_formed &= reader.hex(3 + lanes, 32);
      record.array.checksum = reader.number[31:0];
      if (!well_formed) begin
        error_text = $sformatf("scenario: malformed c record at %s", reader.where());
        return -1;
      end

      for (int p = 0; p < lanes; p++) begin
        if (!reader.signed_hex(3 + p, record.array.value[p])) begin
          error_text = $sformatf("scenario: input %0d out of range at %s", p, reader.where());
          return -1;
        end
      end
      record.array.known = 1'b1;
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
        text = $sformatf("%s %0d", text, slave_error);

        // PRDATA of a write goes last, so a reader of the shorter record still parses it
        if (current.write) text = $sformatf("%s %h", text, read_data);
        log.put(text);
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
