// ============================================================================
// skw_array_pkg.sv : behavioural sub-ADC array and ring divider
// ============================================================================

// The divider and the array share this package file.
/* verilator lint_off DECLFILENAME */
package skw_array_pkg;
  import skw_tb_pkg::*;

  // verilog_format: off
  localparam int          RequestLead   = 4;
  localparam int unsigned ChecksumBasis = 32'd2166136261;
  localparam int unsigned ChecksumPrime = 32'd16777619;
  localparam int unsigned ShownLimit    = 4;
  // verilog_format: on

  // Rotation of the frame sampled in a clock, and whether the next frame
  // skips, which cuts this frame's conversions short
  typedef struct packed {
    logic [3:0] rotation;
    logic       terminated;
  } divider_state_t;

  // ==========================================================================
  // Ring divider
  // ==========================================================================

  // A request in clock c makes the frame of clock c + 4 a skip frame. While
  // rst_ni is low the divider returns to rotation 0 and drops pending
  // requests, unless a hold fault keeps the rotation through that reset.
  class skw_divider_model;
    skw_tb_log         log;
    skip_set_t         expected;
    skip_set_t         spontaneous;
    skip_set_t         holds;
    int unsigned       lanes;

    int unsigned       rotation;
    logic        [3:0] pending;
    bit                in_reset;
    bit                holding;

    function new(input skw_tb_log log_handle, input int lane_count, input skw_scenario scenario);
      log         = log_handle;
      lanes       = lane_count;
      expected    = scenario.skip_expected;
      spontaneous = scenario.spontaneous;
      holds       = scenario.divider_holds;
      rotation    = 0;
      pending     = '0;
      in_reset    = 1'b0;
      holding     = 1'b0;
    endfunction

    function divider_state_t advance(input int unsigned clock, input logic rst_n);
      divider_state_t state;

      if (!rst_n) begin
        if (!in_reset) holding = holds.exists(clock);
        in_reset = 1'b1;
        pending  = '0;
        if (!holding) rotation = 0;
        state.rotation   = 4'(rotation);
        state.terminated = 1'b0;
        return state;
      end

      in_reset = 1'b0;
      if (pending[RequestLead-1] || spontaneous.exists(clock)) rotation = (rotation + 1) % lanes;
      state.rotation   = 4'(rotation);
      state.terminated = pending[RequestLead-2] || spontaneous.exists(clock + 1);
      return state;
    endfunction

    // Request of this clock, checked against the scenario's k records
    function void sample (input int unsigned clock, input logic rst_n, input logic skip);
      bit wanted;

      wanted = expected.exists(clock);
      if (skip) log.put($sformatf("s %0d", clock));
      if (skip && !wanted) log.error(clock, "divider: skip request without a k record");
      if (!skip && wanted) log.error(clock, "divider: k record without a skip request");
      pending = {pending[RequestLead-2:0], skip && rst_n};
    endfunction

    function void finish(input int unsigned last_clock);
      foreach (expected[clock]) begin
        if (clock > last_clock) log.error(last_clock, $sformatf("divider: k record at %0d", clock));
      end
    endfunction
  endclass

  // ==========================================================================
  // Sub-ADC array
  // ==========================================================================

  class skw_array_model;
    typedef logic signed [MaxWidth-1:0] code_t;

    skw_tb_log   log;
    lane_fault_t faults          [$];
    lane_fault_t silences        [$];
    int          lanes;
    int          width;
    int          unresolved;
    int          fraction;

    // group 1 words of the previous frame and words delayed by a late fault
    lane_set_t   held;
    lane_set_t   carry;

    bit          rotation_wrong;
    bit          collision;
    int unsigned checksum_errors;

    function new(input skw_tb_log log_handle, input skw_scenario scenario, input int lane_count,
                 input int word_width);
      log             = log_handle;
      faults          = scenario.lane_faults;
      fraction        = int'(scenario.fraction);
      lanes           = lane_count;
      width           = word_width;
      unresolved      = (word_width + lane_count - 1) / lane_count;
      held            = '0;
      carry           = '0;
      rotation_wrong  = 1'b0;
      collision       = 1'b0;
      checksum_errors = 0;
    endfunction

    // Two words of one lane in one clock stop the test
    function bit stopped();
      return collision;
    endfunction

    // Round half up to the LSB, then clip to the N-bit range
    function code_t quantize(input logic signed [ValueWidth-1:0] value);
      longint code;
      longint limit;

      limit = longint'(1) <<< (width - 1);
      code  = (longint'(value) + (longint'(1) <<< (fraction - 1))) >>> fraction;
      if (code < -limit) code = -limit;
      if (code > limit - 1) code = limit - 1;
      return code_t'(code);
    endfunction

    function logic [31:0] checksum(input lane_set_t lane_set);
      logic [31:0] digest;
      logic [15:0] lane_value;

      digest = ChecksumBasis;
      for (int s = 0; s < lanes; s++) begin
        lane_value = {lane_set.valid[s], lane_set.early[s], 14'(lane_set.word[s])};
        lane_value &= {2'b11, 14'((1 << width) - 1)};
        digest = (digest ^ 32'(lane_value)) * ChecksumPrime;
      end
      return digest;
    endfunction

    // Lanes of this clock: group 0 of the frame sampled now, group 1 of the
    // frame sampled one clock earlier, then the faults of the scenario
    function lane_set_t present(input int unsigned clock, input logic rst_n,
                                input divider_state_t divider, input array_input_t input_record);
      lane_set_t          lane_set;
      lane_set_t          next_held;
      code_t              code;
      bit                 terminated;
      int unsigned        lane;
      logic        [31:0] digest;

      lane_set  = rst_n ? held : '0;
      next_held = '0;

      // sample, terminate early and place by the divider's rotation
      if (rst_n && input_record.sampled) begin
        check_rotation(clock, divider.rotation, input_record.rotation);
        for (int p = 0; p < lanes; p++) begin
          lane       = (p + int'(divider.rotation)) % lanes;
          terminated = divider.terminated && p != 0;
          code       = quantize(input_record.value[p]);
          if (terminated) code &= ~code_t'((1 << unresolved) - 1);
          if (lane < lanes / 2 ? lane_set.valid[lane] : next_held.valid[lane]) begin
            log.error(clock, $sformatf("array: two words for lane %0d in one clock", lane));
            collision = 1'b1;
          end
          if (lane < lanes / 2) begin
            lane_set.valid[lane] = 1'b1;
            lane_set.early[lane] = terminated;
            lane_set.word[lane]  = code;
          end else begin
            next_held.valid[lane] = 1'b1;
            next_held.early[lane] = terminated;
            next_held.word[lane]  = code;
          end
        end
      end
      held = next_held;

      apply_faults(clock, lane_set);

      // no word in reset, and an idle lane drives zero
      if (!rst_n) lane_set.valid = '0;
      lane_set.early &= lane_set.valid;
      for (int s = 0; s < lanes; s++) if (!lane_set.valid[s]) lane_set.word[s] = '0;

      if (input_record.known) begin
        digest = checksum(lane_set);
        if (digest != input_record.checksum) begin
          checksum_errors++;
          if (checksum_errors <= ShownLimit)
            log.error(clock, $sformatf(
                      "array: lane checksum %h differs from the scenario's %h (valid %h early %h)",
                      digest,
                      input_record.checksum,
                      lane_set.valid,
                      lane_set.early
                      ));
        end
      end
      return lane_set;
    endfunction

    // The input of a clock was written for the rotation that the expected
    // schedule gives, so a divider elsewhere means the block's skips deviate
    // from it. The first clock of every such run is reported.
    function void check_rotation(input int unsigned clock, input logic [3:0] rotation,
                                 input logic [3:0] expected_rotation);
      bit wrong;

      wrong = rotation != expected_rotation;
      if (wrong && !rotation_wrong) begin
        log.error(clock, $sformatf(
                  "array: divider at rotation %0d, input written for rotation %0d",
                  rotation,
                  expected_rotation
                  ));
      end
      rotation_wrong = wrong;
    endfunction

    function void apply_faults(input int unsigned clock, inout lane_set_t lane_set);
      lane_fault_t fault;
      int unsigned lane;

      // words delayed from the previous clock
      for (int s = 0; s < lanes; s++) begin
        if (carry.valid[s]) begin
          lane_set.valid[s] = 1'b1;
          lane_set.early[s] = carry.early[s];
          lane_set.word[s]  = carry.word[s];
        end
      end
      carry = '0;

      // silences started in an earlier clock
      for (int index = silences.size() - 1; index >= 0; index--) begin
        if (clock >= silences[index].stop_clock) silences.delete(index);
        else lane_set.valid[silences[index].lane] = 1'b0;
      end

      // faults of this clock in file order
      while (faults.size() != 0 && faults[0].clock < clock) void'(faults.pop_front());
      while (faults.size() != 0 && faults[0].clock == clock) begin
        fault = faults.pop_front();
        lane  = int'(fault.lane);
        case (fault.kind)
          FaultMissing: lane_set.valid[lane] = 1'b0;
          FaultLate: begin
            if (!lane_set.valid[lane]) log.error(clock, "array: late word fault on an idle lane");
            carry.valid[lane]    = lane_set.valid[lane];
            carry.early[lane]    = lane_set.early[lane];
            carry.word[lane]     = lane_set.word[lane];
            lane_set.valid[lane] = 1'b0;
          end
          FaultFlag:    lane_set.early[lane] = !lane_set.early[lane];
          FaultSpurious: begin
            if (lane_set.valid[lane]) log.error(clock, "array: spurious word meets a real word");
            lane_set.valid[lane] = 1'b1;
            lane_set.early[lane] = 1'b0;
            lane_set.word[lane]  = fault.word;
          end
          FaultSilent: begin
            lane_set.valid[lane] = 1'b0;
            silences.push_back(fault);
          end
          default:      log.error(clock, "array: unknown lane fault");
        endcase
      end
    endfunction

    function void finish(input int unsigned last_clock);
      if (checksum_errors > ShownLimit) begin
        log.error(last_clock, $sformatf(
                  "array: %0d clocks with a lane checksum that differs", checksum_errors));
      end
    endfunction
  endclass

endpackage
/* verilator lint_on DECLFILENAME */
