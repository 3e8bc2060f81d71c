module crs_tb_adc (
    input  logic        clk,
    output logic        s_adc_valid,
    output logic [ 3:0] s_adc_channel,
    output logic [13:0] s_adc_data
);

  localparam int LOSE = 0;
  localparam int LOSE_CHANNEL0 = 1;
  localparam int DUPLICATE = 2;
  localparam int MISTAG = 3;

  bit running = 0;
  int unsigned gap_percent = 0;
  int unsigned noise = 6;
  int unsigned errors_per_million = 0;
  longint unsigned frame = 0;
  int channel = 0;
  longint unsigned words_sent = 0;
  longint unsigned words_lost = 0;
  longint unsigned words_duplicated = 0;
  longint unsigned words_mistagged = 0;
  longint unsigned idle_cycles = 0;

  // words sent with the tag forced to stuck_tag, as from a stuck tag line; stuck_stop stops the ADC after them
  int unsigned stuck_words = 0;
  logic [3:0] stuck_tag = 15;
  bit stuck_stop = 0;

  typedef struct {
    longint unsigned start;
    real amplitude[16];
    int delay[16];
    real tau;
    real period;
    longint unsigned end_frame;
  } impact_t;
  impact_t impacts[$];
  longint unsigned impacts_added = 0;

  // directed tag errors at a frame and channel
  typedef struct {
    longint unsigned frame;
    int channel;
    int kind;
    int tag;
  } injection_t;
  injection_t injections[$];

  // playback of a generated stream file (kinds: frames, idle cycles, single tagged words)
  int playback_file = 0;
  bit playback = 0;
  int record_kind = 0;
  int record_left = 0;
  int frame_channel = 0;

  bit duplicate_pending = 0;
  logic [3:0] duplicate_channel;
  logic [13:0] duplicate_data;

  initial begin
    s_adc_valid = 0;
    s_adc_channel = 0;
    s_adc_data = 0;
  end

  function automatic void start();
    running = 1;
  endfunction

  function automatic void stop();
    running = 0;
  endfunction

  function automatic void add_impact(longint unsigned start_frame, real amplitude, int source, int spread,
                                     real tau, real period);
    impact_t impact;
    int longest = 0;
    impact.start = start_frame;
    impact.tau = tau;
    impact.period = period;
    for (int c = 0; c < 16; c++) begin
      int distance = c > source ? c - source : source - c;
      impact.delay[c] = distance * spread;
      impact.amplitude[c] = amplitude / (1.0 + 0.25 * distance);
      if (impact.delay[c] > longest) longest = impact.delay[c];
    end
    impact.end_frame = start_frame + longest + longint'(10.0 * tau) + 1;
    impacts.push_back(impact);
    impacts_added++;
  endfunction

  function automatic void add_random_impact(longint unsigned start_frame);
    add_impact(start_frame, 300.0 + $urandom_range(6000), $urandom_range(15), $urandom_range(6),
               8.0 + $urandom_range(120), 3.0 + $urandom_range(40));
  endfunction

  function automatic void inject(longint unsigned at_frame, int at_channel, int kind, int tag);
    injection_t injection;
    injection.frame = at_frame;
    injection.channel = at_channel;
    injection.kind = kind;
    injection.tag = tag;
    injections.push_back(injection);
  endfunction

  function automatic bit open_playback(string path);
    string magic = "";
    playback_file = $fopen(path, "rb");
    if (playback_file == 0) return 0;
    for (int i = 0; i < 8; i++) magic = {magic, string'(8'($fgetc(playback_file)))};
    if (magic != "CRSADC1\n") $fatal(1, "adc: %s is not a stream file", path);
    record_left = 0;
    frame_channel = 0;
    playback = 1;
    return 1;
  endfunction

  function automatic int read_u16();
    int low = $fgetc(playback_file);
    int high = $fgetc(playback_file);
    if (low < 0 || high < 0) $fatal(1, "adc: stream file ends inside a record");
    return (high << 8) | low;
  endfunction

  // next cycle of the stream: 1 with a word, 0 idle; ends playback at the closing header
  function automatic bit playback_next(output logic [3:0] tag, output logic [13:0] data);
    int header;
    int code;
    while (record_left == 0) begin
      header = read_u16();
      if (header == 0) begin
        playback = 0;
        running = 0;
        $fclose(playback_file);
        return 0;
      end
      record_kind = header >> 13;
      record_left = header & 13'h1FFF;
      if (record_kind == 1) record_left *= 16;
      frame_channel = 0;
    end
    record_left--;
    case (record_kind)
      1: begin
        code = read_u16();
        tag = 4'(frame_channel);
        data = 14'(code);
        frame_channel = (frame_channel + 1) % 16;
        if (frame_channel == 0) frame++;
        return 1;
      end
      2: return 0;
      default: begin
        tag = 4'(read_u16());
        data = 14'(read_u16());
        return 1;
      end
    endcase
  endfunction

  // +adc_file=<path> replaces the synthetic scene with a generated stream
  function automatic bit open_playback_option();
    string path;
    if (!$value$plusargs("adc_file=%s", path)) return 0;
    if (!open_playback(path)) $fatal(1, "adc: cannot open %s", path);
    return 1;
  endfunction

  function automatic logic [13:0] sample(longint unsigned at_frame, int at_channel);
    real value = real'($urandom_range(2 * noise)) - real'(noise);
    int code;
    foreach (impacts[i]) begin
      if (at_frame >= impacts[i].start + impacts[i].delay[at_channel]) begin
        real t = real'(at_frame - impacts[i].start - impacts[i].delay[at_channel]);
        value += impacts[i].amplitude[at_channel] * $exp(-t / impacts[i].tau) *
            $sin(6.283185307179586 * t / impacts[i].period + 0.3);
      end
    end
    if (value > 8191.0) value = 8191.0;
    if (value < -8192.0) value = -8192.0;
    code = int'(value);
    return code[13:0];
  endfunction

  function automatic int decide(longint unsigned at_frame, int at_channel);
    foreach (injections[i]) begin
      if (injections[i].frame == at_frame && injections[i].channel == at_channel) begin
        int kind = injections[i].kind;
        injections.delete(i);
        return kind;
      end
    end
    if (errors_per_million != 0 && $urandom_range(999999) < errors_per_million) begin
      int kind = $urandom_range(3);
      if (kind == LOSE_CHANNEL0) return at_channel == 0 ? LOSE : -1;
      return kind;
    end
    return -1;
  endfunction

  function automatic void advance();
    channel++;
    if (channel == 16) begin
      channel = 0;
      frame++;
      while (impacts.size() > 0 && impacts[0].end_frame < frame) void'(impacts.pop_front());
    end
  endfunction

  always @(posedge clk) begin
    if (!running) begin
      s_adc_valid <= 0;
      idle_cycles++;
    end else if (duplicate_pending) begin
      s_adc_valid <= 1;
      s_adc_channel <= duplicate_channel;
      s_adc_data <= duplicate_data;
      duplicate_pending = 0;
    end else if (gap_percent != 0 && $urandom_range(99) < gap_percent) begin
      s_adc_valid <= 0;
      idle_cycles++;
    end else if (playback) begin
      logic [3:0] tag;
      logic [13:0] data;
      if (playback_next(tag, data)) begin
        s_adc_valid <= 1;
        s_adc_channel <= tag;
        s_adc_data <= data;
        words_sent++;
      end else begin
        s_adc_valid <= 0;
        idle_cycles++;
      end
    end else begin
      automatic bit sent = 0;
      for (int tries = 0; tries < 16 && !sent; tries++) begin
        automatic int kind = decide(frame, channel);
        automatic logic [3:0] tag = 4'(channel);
        automatic logic [13:0] data = sample(frame, channel);
        if (kind == LOSE || kind == LOSE_CHANNEL0) begin
          words_lost++;
        end else begin
          if (kind == MISTAG) begin
            tag = 4'(channel + 1 + $urandom_range(14));
            words_mistagged++;
          end
          if (kind == DUPLICATE) begin
            duplicate_pending = 1;
            duplicate_channel = tag;
            duplicate_data = data;
            words_duplicated++;
          end
          if (stuck_words != 0) begin
            tag = stuck_tag;
            stuck_words--;
            if (stuck_words == 0 && stuck_stop) running = 0;
          end
          s_adc_valid <= 1;
          s_adc_channel <= tag;
          s_adc_data <= data;
          words_sent++;
          sent = 1;
        end
        advance();
      end
      if (!sent) s_adc_valid <= 0;
    end
  end

endmodule
