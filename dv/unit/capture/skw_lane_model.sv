// ============================================================================
// skw_lane_model.sv : behavioural sub-ADC array and ring divider
// ============================================================================
module skw_lane_model
  import skw_capture_tb_pkg::*;
#(
    parameter int M = 16,
    parameter int N = 12
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                div_skip_i,
    output logic [M-1:0][N-1:0] adc_word_o,
    output logic [M-1:0]        adc_valid_o,
    output logic [M-1:0]        adc_early_o
);

  // verilog_format: off
  localparam int GROUP_LANES = M / 2;
  localparam int UNRESOLVED  = (N + M - 1) / M;
  localparam int HISTORY     = 16;
  // verilog_format: on

  typedef struct {
    fault_e kind;
    int     lane;
    int     frame;
    int     last_frame;
    int     value;
  } fault_t;

  typedef struct {
    logic [M-1:0][N-1:0] word;
    logic [M-1:0]        early;
  } frame_words_t;

  // ==========================================================================
  // Case knobs
  // ==========================================================================
  // start_delay places frame 0 that many usable clocks after reset, and
  // frames are numbered by the model's own nominal clocks from there. With
  // early_noise set, a flagged word carries hashed bits in its unresolved
  // bits instead of zeros.
  int           start_delay;
  bit           send_previous;
  bit           early_noise;
  int unsigned  data_seed;
  fault_t       faults        [      $];

  int           usable_count;
  int           divider_rot;
  bit           request_line  [HISTORY];
  frame_words_t frame_line    [HISTORY];

  initial begin
    start_delay   = 0;
    send_previous = 1'b1;
    early_noise   = 1'b0;
    data_seed     = 1;
    usable_count  = -1;
    divider_rot   = 0;
    adc_word_o    = '0;
    adc_valid_o   = '0;
    adc_early_o   = '0;
    foreach (request_line[i]) request_line[i] = 1'b0;
  end

  function automatic void clear_faults();
    faults.delete();
  endfunction

  function automatic void add_fault(fault_e kind, int lane, int frame, int last_frame = 0,
                                    int value = 0);
    fault_t entry;
    entry.kind       = kind;
    entry.lane       = lane;
    entry.frame      = frame;
    entry.last_frame = last_frame;
    entry.value      = value;
    faults.push_back(entry);
  endfunction

  function automatic bit has_fault(fault_e kind, int lane, int frame);
    foreach (faults[i]) begin
      if (faults[i].kind == kind && faults[i].frame == frame &&
          (lane < 0 || faults[i].lane == lane)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic int stuck_value(int lane, int frame);
    foreach (faults[i]) begin
      if (faults[i].kind == FAULT_STUCK && faults[i].lane == lane &&
          frame >= faults[i].frame && frame <= faults[i].last_frame) begin
        return faults[i].value;
      end
    end
    return -1;
  endfunction

  // ==========================================================================
  // Input signal
  // ==========================================================================
  // A hashed sample stream with a few full-scale codes mixed in so that the
  // clip marks see traffic.
  function automatic logic [N-1:0] sample_value(int n);
    logic [31:0] mixed;
    mixed = 32'(n) * 32'h9E37_79B1 ^ 32'(data_seed) * 32'h85EB_CA6B;
    mixed = mixed ^ (mixed >> 15);
    mixed = mixed * 32'h2C1B_3C6D;
    mixed = mixed ^ (mixed >> 12);
    if (mixed[31:26] == 6'd0) return {1'b1, {(N - 1) {1'b0}}};
    if (mixed[31:26] == 6'd1) return {1'b0, {(N - 1) {1'b1}}};
    return mixed[N-1:0];
  endfunction

  function automatic logic [N-1:0] drop_unresolved(logic [N-1:0] word, int n);
    logic [N-1:0] low;
    low = early_noise ? sample_value(~n) & N'((1 << UNRESOLVED) - 1) : '0;
    return ((word >> UNRESOLVED) << UNRESOLVED) | low;
  endfunction

  // ==========================================================================
  // Divider and conversions
  // ==========================================================================
  // A request seen in clock c makes the frame of nominal clock c + 4 a skip
  // frame. The frame of clock T is computed in T, with its early flags from
  // the request of clock T - 3.
  function automatic bit skip_at(int frame);
    int clock_offset;
    clock_offset = frame + start_delay;
    if (has_fault(FAULT_SPONTANEOUS, -1, frame)) return 1'b1;
    if (clock_offset - 4 < 0 || clock_offset - 4 > usable_count) return 1'b0;
    return request_line[(clock_offset-4)%HISTORY];
  endfunction

  function automatic frame_words_t convert_frame(int frame, int rot);
    frame_words_t result;
    bit next_skip;
    next_skip = skip_at(frame + 1);
    for (int s = 0; s < M; s++) begin
      int position;
      int stuck;
      logic [N-1:0] value;
      position = (s - rot + M) % M;
      stuck    = stuck_value(s, frame);
      value    = (stuck >= 0) ? N'(stuck) : sample_value(frame * M + position);
      result.early[s] = next_skip && (s != rot);
      result.word[s]  = result.early[s] ? drop_unresolved(value, frame * M + position) : value;
      if (has_fault(FAULT_FLIP, s, frame)) result.early[s] = !result.early[s];
    end
    return result;
  endfunction

  // ==========================================================================
  // Clocking
  // ==========================================================================
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      usable_count = -1;
      divider_rot  = 0;
      foreach (request_line[i]) request_line[i] = 1'b0;
    end else begin
      usable_count = usable_count + 1;
      request_line[usable_count%HISTORY] = div_skip_i;
    end
  end

  always @(negedge clk_i) begin
    int clock;
    int frame;
    // lanes without a word carry noise
    adc_valid_o = '0;
    for (int s = 0; s < M; s++) begin
      adc_word_o[s]  = N'($urandom);
      adc_early_o[s] = 1'($urandom);
    end
    if (rst_ni) begin
      clock = usable_count + 1;
      frame = clock - start_delay;

      if (frame >= -1) begin
        if (frame >= 0 && has_fault(FAULT_SLIP, -1, frame)) divider_rot = (divider_rot + 1) % M;
        if (frame >= 0 && skip_at(frame)) divider_rot = (divider_rot + 1) % M;
        frame_line[(frame+HISTORY)%HISTORY] = convert_frame(frame, divider_rot);
      end

      for (int s = 0; s < M; s++) begin
        int lane_frame;
        int word_frame;
        lane_frame = (s < GROUP_LANES) ? frame : frame - 1;
        word_frame = has_fault(FAULT_LATE, s, lane_frame - 1) ? lane_frame - 1 : lane_frame;
        if (lane_frame >= 0 ||
            (lane_frame == -1 && s >= GROUP_LANES && send_previous && start_delay > 0)) begin
          adc_valid_o[s] = (word_frame != lane_frame) ||
              (!has_fault(FAULT_LOSE, s, lane_frame) && !has_fault(FAULT_LATE, s, lane_frame));
          if (adc_valid_o[s]) begin
            adc_word_o[s]  = frame_line[(word_frame+HISTORY)%HISTORY].word[s];
            adc_early_o[s] = frame_line[(word_frame+HISTORY)%HISTORY].early[s];
          end
        end else if (has_fault(FAULT_SPURIOUS, s, clock)) begin
          adc_valid_o[s] = 1'b1;
          adc_word_o[s]  = sample_value(clock * 7 + s);
          adc_early_o[s] = clock[0];
        end
      end
    end
  end

endmodule
