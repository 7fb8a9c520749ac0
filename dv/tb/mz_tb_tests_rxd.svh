// Decision-side tests on the echo channel

localparam int RXD_ECHO_SYMBOLS = 6000;
localparam int RXD_DUPLEX_SYMBOLS = 3000;
localparam int RXD_DATA_SYMBOLS = 3000;
localparam int RXD_READ_EVERY = 97;

// Every pair trains its echo canceller, then runs DUPLEX_TRAIN and DATA on
// its own echo residual. With no far end, the decisions follow the residual
// noise, which still drives every loop of the decision side.
class mz_tb_rx_decision_echo extends mz_tb_ec_test;
  longint unsigned symbols = RXD_DATA_SYMBOLS;

  function new(mz_tb_env env);
    super.new("rx_decision_echo", env);
    void'($value$plusargs("SYMBOLS=%d", symbols));
    budget = (RXD_ECHO_SYMBOLS + RXD_DUPLEX_SYMBOLS + symbols + 400) * TB_SLOTS + 400000;
  endfunction

  // Read one random FFE or DFE tap of a pair; the register reference hands it to the scoreboard
  task read_window(int p);
    logic [31:0] data;
    longint unsigned frame;
    int slot;
    bit dfe = urand_range(0, 1) == 1;
    int tap = dfe ? urand_range(1, DFE_TAPS) : urand_range(0, FFE_TAPS - 1);
    int unsigned offset = dfe ? WIN_DFE + 4 * (tap - 1) : WIN_FFE + 4 * tap;
    read_at(pair_addr(p, offset), data, frame, slot);
  endtask

  task run_reading(longint unsigned count);
    longint unsigned last = env.frame + count;
    while (env.frame < last) begin
      frames(RXD_READ_EVERY);
      for (int p = 0; p < TB_PAIRS; p++) read_window(p);
    end
  endtask

  task body();
    longint unsigned data_start;

    ec_start("short");
    for (int p = 0; p < TB_PAIRS; p++) configure(p, 'h2000);

    enter_all(ST_ECHO_TRAIN);
    tb_info($sformatf("ECHO_TRAIN from frame %0d for %0d symbols", state_frame[0], RXD_ECHO_SYMBOLS
            ));
    run_reading(RXD_ECHO_SYMBOLS);

    enter_all(ST_DUPLEX_TRAIN);
    tb_info($sformatf(
            "DUPLEX_TRAIN from frame %0d for %0d symbols", state_frame[0], RXD_DUPLEX_SYMBOLS));
    run_reading(RXD_DUPLEX_SYMBOLS);

    for (int p = 0; p < TB_PAIRS; p++) set_rate(p, 3 + p, 3 + p);
    enter_all(ST_DATA);
    data_start = state_frame[0];
    tb_info($sformatf("DATA from frame %0d for %0d symbols", data_start, symbols));
    run_reading(symbols);

    for (int p = 0; p < TB_PAIRS; p++) begin
      mz_tb_rxd_ref rxd = env.pairs[p].rxd;
      longint unsigned frames_run = env.frame - 2;
      check(rxd.compared[RXD_STREAM_DEC] + RXD_BACKLOG_LIMIT >= frames_run, $sformatf(
            "pair %0d: only %0d decisions compared over %0d frames",
            p,
            rxd.compared[RXD_STREAM_DEC],
            frames_run
            ));
      check(rxd.compared[RXD_STREAM_GROWTH] + RXD_BACKLOG_LIMIT >= symbols, $sformatf(
            "pair %0d: only %0d metric growths compared over %0d DATA symbols",
            p,
            rxd.compared[RXD_STREAM_GROWTH],
            symbols
            ));
      check(rxd.compared[RXD_STREAM_BEAT] + 2 * RXD_FIFO_DEPTH >= symbols - 48, $sformatf(
            "pair %0d: only %0d payload beats compared", p, rxd.compared[RXD_STREAM_BEAT]));
      check(rxd.reads_checked > 0, $sformatf("pair %0d: no window read checked", p));
      check(rxd.mismatches == 0, $sformatf(
            "pair %0d: %0d decision-side values differ from the model", p, rxd.mismatches));
    end
  endtask
endclass
