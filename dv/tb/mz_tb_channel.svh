// Echo channel from the DAC port to the ADC port

localparam int unsigned CHANNEL_HISTORY = 4096;
localparam int unsigned CHANNEL_TABLE_SHIFT = 17;
localparam int unsigned CHANNEL_ADC_SHIFT = 5;
localparam int unsigned CHANNEL_NOISE_SD = 32;
localparam int unsigned CHANNEL_MARGIN = 1;

class mz_tb_channel;
  int pair;
  bit enabled;
  string source;
  longint taps[$];
  int history[CHANNEL_HISTORY];
  longint unsigned dac_count;

  // ADC sample k is the DAC-rate output 2k + offset, fixed at the first sample
  // formed after the DAC has sent two samples
  bit offset_set;
  longint offset;

  // Sample index and running flag of the pair, set by the environment each cycle
  longint unsigned next_index;
  bit running;
  bit dac_started;

  int noise_sd;
  int noise_seed;

  // Far-end test source: a 2-PAM level held for both samples of a symbol, random
  // unless a test has queued its symbols (one for the positive level)
  int far_level;
  int far_sign;
  bit far_queue[$];
  longint unsigned far_samples;
  longint unsigned samples;
  longint unsigned underruns;
  longint unsigned full_scale;

  function new(int pair);
    this.pair = pair;
  endfunction

  // Read a generated table: one signed tap per line, '#' starts a comment line
  function bit load(string path);
    int fd;
    string line;
    longint value;

    taps.delete();
    fd = $fopen(path, "r");
    if (fd == 0) begin
      tb_error($sformatf("pair %0d: cannot open the loop table %s", pair, path));
      return 0;
    end
    while ($fgets(
        line, fd
    ) != 0) begin
      if (line.len() == 0 || line[0] == "#") continue;
      if ($sscanf(line, "%d", value) == 1) taps.push_back(value);
    end
    $fclose(fd);
    if (taps.size() == 0 || taps.size() >= CHANNEL_HISTORY) begin
      tb_error($sformatf("pair %0d: loop table %s holds %0d taps", pair, path, taps.size()));
      return 0;
    end
    source  = path;
    enabled = 1;
    tb_info($sformatf("pair %0d: echo channel from %s, %0d taps", pair, path, taps.size()));
    return 1;
  endfunction

  // Channel with no echo path, so the ADC sees only noise and the far-end source
  function void quiet();
    taps.delete();
    source  = "quiet";
    enabled = 1;
    tb_info($sformatf("pair %0d: quiet channel", pair));
  endfunction

  function void set_far(int level);
    far_level = level;
    tb_info($sformatf("pair %0d: far-end source at level %0d", pair, level));
  endfunction

  function void set_noise(int sd, int seed);
    noise_sd   = sd;
    noise_seed = seed;
  endfunction

  // DAC port sample shown after a strobe
  function void dac_sample(int value);
    if (value == 32767 || value == -32768) full_scale++;
    history[dac_count%CHANNEL_HISTORY] = value;
    dac_count++;
  endfunction

  // ADC sample for a strobe driven now
  function logic [15:0] adc_sample();
    longint k = longint'(next_index);
    longint index;
    longint acc = 0;
    longint v;
    int noise = 0;

    // Fix the offset so that d_0, the odd samples, falls on DAC phase 2
    if (!offset_set && dac_started && dac_count >= 2) begin
      offset = longint'(dac_count) - 1 - CHANNEL_MARGIN - 2 * k;
      offset = offset - (((offset % 4) + 4) % 4);
      offset_set = 1;
      tb_info($sformatf(
              "pair %0d: echo channel takes ADC sample k from DAC-rate output 2k %0d", pair, offset
              ));
    end
    if (offset_set && taps.size() != 0) begin
      index = 2 * k + offset;
      if (index >= longint'(dac_count)) begin
        underruns++;
        tb_error(
            $sformatf(
            "pair %0d: echo channel needs DAC sample %0d, only %0d sent", pair, index, dac_count));
      end
      for (int j = 0; j < taps.size() && index - j >= 0; j++) begin
        acc += taps[j] * longint'(history[(index-j)%CHANNEL_HISTORY]);
      end
    end

    // Noise at the ADC input, then round and saturate
    if (noise_sd != 0) noise = $dist_normal(noise_seed, 0, noise_sd);
    v = (acc >>> CHANNEL_TABLE_SHIFT) + noise;
    v = (v + (1 << (CHANNEL_ADC_SHIFT - 1))) >>> CHANNEL_ADC_SHIFT;
    if (far_samples % 2 == 0 && far_queue.size() != 0) far_sign = far_queue.pop_front() ? 1 : -1;
    else if (far_samples % 2 == 0) far_sign = $urandom_range(1, 0) ? 1 : -1;
    far_samples++;
    v += far_sign * far_level;
    if (v > 32767) v = 32767;
    if (v < -32768) v = -32768;
    samples++;
    return 16'(v);
  endfunction
endclass
