// Decision-side corner cases

localparam int RXE_ROUND_SYMBOLS = 1000;
localparam int RXE_ROUND_GAIN = 4;
localparam int RXE_ROUND_HITS_MIN = 20;
localparam int RXE_SEARCH_ECHO = 200;
localparam int RXE_SEARCH_SYMBOLS = 1200;
localparam int RXE_SEARCH_READ_EVERY = 40;

// With every other tap at zero, the reference value 3 * 2^20 - 1 puts the
// equalizer sum one LSB below the rounding half of z exactly when the tap's
// input is 1, and z(n) is 1 for that input alone. A small gain and a frozen,
// untrained echo canceller keep the residual near zero, so the input is often 1.
class mz_tb_rx_ffe_rounding extends mz_tb_ec_test;
  longint unsigned symbols = RXE_ROUND_SYMBOLS;
  int gain = RXE_ROUND_GAIN;

  function new(mz_tb_env env);
    super.new("rx_ffe_rounding", env);
    void'($value$plusargs("SYMBOLS=%d", symbols));
    void'($value$plusargs("GAIN=%d", gain));
    budget = (symbols + 600) * TB_SLOTS + 400000;
  endfunction

  task body();
    longint unsigned hits [TB_PAIRS];
    longint unsigned first[TB_PAIRS];

    ec_start("short");
    for (int p = 0; p < TB_PAIRS; p++) begin
      configure(p, gain);
      write_ok(pair_addr(p, REG_EC_CTRL), 1);
      write_ok(pair_addr(p, REG_RX_FFE_REF), 32'h2F_FFFF);
      set_rate(p, 3 + p, 3 + p);
    end
    enter_all(ST_DATA);
    tb_info($sformatf(
            "DATA with gain %0d from frame %0d for %0d symbols", gain, state_frame[0], symbols));

    // Count the symbols whose model z marks the sum just below the half
    foreach (first[p]) first[p] = env.pairs[p].rxd.compared[RXD_STREAM_Z];
    for (longint unsigned n = 0; n < symbols; n++) begin
      frames(1);
      for (int p = 0; p < TB_PAIRS; p++) if (env.pairs[p].rxd.z == 1) hits[p]++;
    end

    for (int p = 0; p < TB_PAIRS; p++) begin
      mz_tb_rxd_ref rxd = env.pairs[p].rxd;
      longint unsigned compared = rxd.compared[RXD_STREAM_Z] - first[p];
      tb_info($sformatf(
              "pair %0d: %0d z compared, %0d of them one LSB below the half", p, compared, hits[p]
              ));
      check(hits[p] >= RXE_ROUND_HITS_MIN, $sformatf(
            "pair %0d: only %0d sums one LSB below the half", p, hits[p]));
      check(compared + RXD_BACKLOG_LIMIT >= symbols, $sformatf(
            "pair %0d: only %0d z compared over %0d symbols", p, compared, symbols));
      check(rxd.mismatches == 0, $sformatf(
            "pair %0d: %0d decision-side values differ from the model", p, rxd.mismatches));
    end
  endtask
endclass

// Every pair in manual DFE_EXPORT on its own echo, with no far end, so the
// deframer searches for a sync word that never comes. The export counters
// and status are read against the model throughout.
class mz_tb_rx_export_search extends mz_tb_ec_test;
  function new(mz_tb_env env);
    super.new("rx_export_search", env);
    budget = (RXE_SEARCH_ECHO + RXE_SEARCH_SYMBOLS + 600) * TB_SLOTS + 400000;
  endfunction

  task body();
    logic [31:0] data;
    longint unsigned checked[TB_PAIRS];
    longint unsigned reads = 0;
    longint unsigned last;

    ec_start("short");
    for (int p = 0; p < TB_PAIRS; p++) configure(p, 'h2000);
    enter_all(ST_ECHO_TRAIN);
    frames(RXE_SEARCH_ECHO);

    enter_all(ST_DFE_EXPORT);
    tb_info($sformatf(
            "DFE_EXPORT from frame %0d for %0d symbols", state_frame[0], RXE_SEARCH_SYMBOLS));
    foreach (checked[p]) checked[p] = env.pairs[p].seq_reads_checked;
    last = env.frame + RXE_SEARCH_SYMBOLS;
    while (env.frame < last) begin
      frames(RXE_SEARCH_READ_EVERY);
      for (int p = 0; p < TB_PAIRS; p++) begin
        read_ok(pair_addr(p, REG_CNT_EXPORT_GOOD), data);
        read_ok(pair_addr(p, REG_CNT_EXPORT_BAD), data);
        read_ok(pair_addr(p, REG_EXPORT_STATUS), data);
      end
      reads += 3;
    end
    frames(2);

    // Export events are matched only against the model's, so look for any
    // left over
    for (int p = 0; p < TB_PAIRS; p++) begin
      mz_tb_rxd_ref rxd = env.pairs[p].rxd;
      int left = rxd.observe_q[RXD_STREAM_EXPORT].size();
      tb_info($sformatf(
              "pair %0d: %0d export reads checked, %0d export events compared",
              p,
              env.pairs[p].seq_reads_checked - checked[p],
              rxd.compared[RXD_STREAM_EXPORT]
              ));
      check(env.pairs[p].seq_reads_checked - checked[p] >= reads, $sformatf(
            "pair %0d: only %0d of %0d export reads checked",
            p,
            env.pairs[p].seq_reads_checked - checked[p],
            reads
            ));
      check(left == 0, $sformatf("pair %0d: %0d export events the model never gave", p, left));
      check(rxd.mismatches == 0, $sformatf(
            "pair %0d: %0d decision-side values differ from the model", p, rxd.mismatches));
    end
  endtask
endclass
