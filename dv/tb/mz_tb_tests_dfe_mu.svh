// Commits of the feedback equalizer's step while it adapts

localparam int DFE_MU_ECHO = 200;
localparam int DFE_MU_FFE_START = 64;
localparam int DFE_MU_SETTLE = 16;
localparam int DFE_MU_MIN = 6;
localparam int DFE_MU_MAX = 20;
localparam int DFE_MU_COMMIT_LAST = 16;
localparam int DFE_MU_DUPLEX_STEP = 5;

// Each step commits a new RX_DFE_CTRL.MU_SHIFT on every pair at one frame
// boundary: 6 and 20 on even pairs, the other end of the range on odd pairs,
// and 0 for a random value. A step marked back to back is followed by a
// commit at the very next boundary, around a read of one tap of each pair
// in the frame between.
localparam int DFE_MU_PLAN[12] = '{6, 20, 6, 20, 0, 20, 0, 6, 0, 20, 0, 6};
localparam bit DFE_MU_BACK_TO_BACK[12] = '{0, 0, 1, 0, 0, 0, 1, 0, 0, 1, 0, 0};

// All four pairs through ECHO_TRAIN into FAR_TRAIN, where the equalizer
// starts after 64 symbols and the feedback equalizer adapts. Then commits of
// RX_DFE_CTRL.MU_SHIFT at several boundaries, one of them together with the
// move to DUPLEX_TRAIN, each followed by reads of every feedback tap of every
// pair through the DFE window from slot 11 of the frame after the commit on,
// which the decision scoreboard compares with the model's taps.
// The update with e(n) in slots 0 to 7 of frame n + 1 must take the mu_b of
// frame n, so the frame after each commit still steps with the old value.
class mz_tb_rx_dfe_mu_commit extends mz_tb_ec_test;
  int mu_now[TB_PAIRS];
  longint unsigned commits;
  longint unsigned changed_steps;
  longint unsigned tap_reads;
  longint unsigned pair_reads[TB_PAIRS];
  longint unsigned late_reads;

  function new(mz_tb_env env);
    super.new("rx_dfe_mu_commit", env);
    budget = (DFE_MU_ECHO + DFE_MU_FFE_START + DFE_MU_SETTLE + 30 * $size(DFE_MU_PLAN) + 400) *
        TB_SLOTS + 400000;
  endfunction

  // D_b = (e 2^5 + 2^(mu - 1)) >> mu
  static function int dfe_step(int e, int mu);
    return int'((longint'(e) * 32 + (longint'(1) << (mu - 1))) >>> mu);
  endfunction

  // Pick a step's value for a pair. A random pick never repeats the value in
  // force, but a fixed value after a random one can.
  function int planned_mu(int step, int p);
    int mu = DFE_MU_PLAN[step];
    if (mu == 0) begin
      do mu = urand_range(DFE_MU_MIN, DFE_MU_MAX); while (mu == mu_now[p]);
    end else if (p % 2 == 1) begin
      mu = DFE_MU_MIN + DFE_MU_MAX - mu;
    end
    return mu;
  endfunction

  task xfer_now(bit write, logic [15:0] addr, logic [31:0] data, output longint unsigned frame,
                output int slot);
    mz_tb_apb_req req = make_req(write, addr, data, write ? 4'hF : 4'h0, 0);
    xfer(req);
    if (req.err) tb_error($sformatf("access to 0x%04h completed with PSLVERR", addr));
    frame = env.frame_of(req.done_cycle);
    slot  = env.slot_of(req.done_cycle);
  endtask

  // Stage a value on every pair
  task stage_mu(int mu[TB_PAIRS], output int first_slot);
    longint unsigned f;
    int s;
    for (int p = 0; p < TB_PAIRS; p++) begin
      xfer_now(1, pair_addr(p, REG_RX_DFE_CTRL), 32'(mu[p]), f, s);
      if (p == 0) first_slot = s;
    end
  endtask

  // Commit every pair in one frame and return that frame
  task commit_all(int step, output longint unsigned frame, output int last_slot);
    longint unsigned f;
    for (int p = 0; p < TB_PAIRS; p++) begin
      xfer_now(1, pair_addr(p, REG_PAIR_CMD), 1 << CMD_COMMIT, f, last_slot);
      if (p == 0) frame = f;
      if (f != frame)
        tb_error($sformatf(
                 "testbench: step %0d, commit of pair %0d in frame %0d, not %0d", step, p, f, frame
                 ));
    end
    commits++;
  endtask

  // Read one feedback tap so that the read completes in a checked slot, 11
  // to 47
  task read_tap(int p, int tap);
    logic [31:0] data;
    longint unsigned frame;
    int slot;
    if (env.slot < RXD_WINDOW_FIRST_SLOT - 2 || env.slot > TB_SLOTS - 3) begin
      to_slot(RXD_WINDOW_FIRST_SLOT - 2);
    end
    xfer_now(0, pair_addr(p, WIN_DFE + 4 * (tap - 1)), '0, frame, slot);
    if (slot < RXD_WINDOW_FIRST_SLOT) late_reads++;
    tap_reads++;
    pair_reads[p]++;
  endtask

  // Read every tap of every pair in a random order
  task read_all_taps();
    int taps[DFE_TAPS];
    foreach (taps[k]) taps[k] = k + 1;
    for (int p = 0; p < TB_PAIRS; p++) begin
      taps.shuffle();
      foreach (taps[k]) read_tap(p, taps[k]);
    end
  endtask

  // Count the pairs whose step after a commit in frame m, e(m) with the mu_b
  // of frame m, differs from a step with the new value
  function void count_changed_steps(int old_mu[TB_PAIRS]);
    for (int p = 0; p < TB_PAIRS; p++) begin
      int e = env.pairs[p].rxd.e;
      if (mz_model_seq_status(p) [SEQ_FFE_ON] != 1) begin
        tb_error($sformatf("pair %0d: equalizer not started at a commit", p));
      end
      if (dfe_step(e, old_mu[p]) != dfe_step(e, mu_now[p])) changed_steps++;
    end
  endfunction

  task body();
    longint unsigned checked[TB_PAIRS];
    longint unsigned skipped[TB_PAIRS];
    longint unsigned frame;
    longint unsigned last_frame;
    bit back_to_back;
    int mu[TB_PAIRS];
    int old_mu[TB_PAIRS];
    int moved;
    longint unsigned planned_reads;

    // Start the equalizer 64 symbols into FAR_TRAIN
    ec_start("short");
    for (int p = 0; p < TB_PAIRS; p++) begin
      configure(p, 'h2000);
      write_ok(pair_addr(p, REG_RX_FFE_CTRL),
               DFE_MU_FFE_START << 16 | env.pairs[p].seq_stage[REG_RX_FFE_CTRL][15:0]);
      mu_now[p] = int'(env.pairs[p].seq_act[REG_RX_DFE_CTRL][4:0]);
    end
    enter_all(ST_ECHO_TRAIN);
    frames(DFE_MU_ECHO);
    enter_all(ST_FAR_TRAIN);
    frames(DFE_MU_FFE_START + DFE_MU_SETTLE);

    // Check that the equalizer runs before the first commit
    for (int p = 0; p < TB_PAIRS; p++) begin
      check(mz_model_seq_status(p) [SEQ_FFE_ON] == 1, $sformatf(
            "pair %0d: the equalizer has not started", p));
      read_expect(pair_addr(p, REG_SEQ_STATUS), 1 << SEQ_FFE_ON, 1 << SEQ_FFE_ON);
      checked[p] = env.pairs[p].rxd.reads_checked;
      skipped[p] = env.pairs[p].rxd.reads_skipped;
    end

    foreach (DFE_MU_PLAN[i]) begin
      int first_slot;
      int last_slot;
      bit duplex = i == DFE_MU_DUPLEX_STEP;
      for (int p = 0; p < TB_PAIRS; p++) begin
        mu[p] = planned_mu(i, p);
        old_mu[p] = mu_now[p];
      end

      // Stage and commit in one frame: in an early random slot, or back to
      // back in the frame right after the last commit, around a read of
      // each pair in that frame
      back_to_back = i > 0 && DFE_MU_BACK_TO_BACK[i-1];
      if (duplex) for (int p = 0; p < TB_PAIRS; p++) set_mode(p, ST_DUPLEX_TRAIN);
      if (!back_to_back) to_slot(urand_range(0, DFE_MU_COMMIT_LAST));
      stage_mu(mu, first_slot);
      if (back_to_back) for (int p = 0; p < TB_PAIRS; p++) read_tap(p, urand_range(1, DFE_TAPS));
      commit_all(i, frame, last_slot);
      tb_info($sformatf(
              "step %0d: MU_SHIFT %0d %0d %0d %0d staged from slot %0d, committed in frame %0d up to slot %0d%s",
              i,
              mu[0],
              mu[1],
              mu[2],
              mu[3],
              first_slot,
              frame,
              last_slot,
              duplex ? " with DUPLEX_TRAIN" : ""
              ));
      if (back_to_back && frame != last_frame + 1) begin
        tb_error($sformatf(
                 "testbench: step %0d committed in frame %0d, not right after frame %0d",
                 i,
                 frame,
                 last_frame
                 ));
      end
      last_frame = frame;
      mu_now = mu;

      // Frame m + 1, whose update takes e(m) with the mu_b of frame m
      while (env.frame <= frame) sync();
      count_changed_steps(old_mu);
      if (duplex) begin
        for (int p = 0; p < TB_PAIRS; p++) begin
          check(env.pairs[p].state_act == ST_DUPLEX_TRAIN, $sformatf(
                "testbench: pair %0d not in DUPLEX_TRAIN after the commit", p));
        end
      end

      // Every tap of every pair, unless the next step commits at once
      if (!DFE_MU_BACK_TO_BACK[i]) read_all_taps();
    end
    frames(2);

    // Check that every read was compared and the taps moved
    moved = 0;
    for (int p = 0; p < TB_PAIRS; p++) begin
      mz_tb_rxd_ref rxd = env.pairs[p].rxd;
      for (int k = 1; k <= DFE_TAPS; k++) if (mz_model_rxd_dfe(p, k) != 0) moved++;
      tb_info($sformatf(
              "pair %0d: %0d window reads checked and %0d skipped since the first commit, b_1 %0d",
              p,
              rxd.reads_checked - checked[p],
              rxd.reads_skipped - skipped[p],
              mz_model_rxd_dfe(
                  p, 1
              )
              ));
      check(rxd.reads_checked - checked[p] == pair_reads[p], $sformatf(
            "pair %0d: %0d DFE window reads compared of %0d",
            p,
            rxd.reads_checked - checked[p],
            pair_reads[p]
            ));
      check(rxd.reads_skipped == skipped[p], $sformatf(
            "pair %0d: %0d DFE window reads not compared", p, rxd.reads_skipped - skipped[p]));
      check(rxd.mismatches == 0, $sformatf(
            "pair %0d: %0d decision-side values differ from the model", p, rxd.mismatches));
    end
    tb_info($sformatf(
            "%0d commits on %0d pairs, %0d of %0d pair commits with a step that the new mu_b changes, %0d tap reads",
            commits,
            TB_PAIRS,
            changed_steps,
            commits * TB_PAIRS,
            tap_reads
            ));
    check(late_reads == 0, $sformatf("testbench: %0d tap reads before slot 11", late_reads));
    planned_reads = 0;
    foreach (DFE_MU_PLAN[i]) begin
      if (!DFE_MU_BACK_TO_BACK[i]) planned_reads += TB_PAIRS * DFE_TAPS;
      if (i > 0 && DFE_MU_BACK_TO_BACK[i-1]) planned_reads += TB_PAIRS;
    end
    check(commits == $size(DFE_MU_PLAN) && tap_reads == planned_reads, $sformatf(
          "testbench: %0d commits and %0d tap reads, planned %0d and %0d",
          commits,
          tap_reads,
          $size(
              DFE_MU_PLAN
          ),
          planned_reads
          ));
    check(changed_steps >= commits * TB_PAIRS / 2, $sformatf(
          "only %0d of %0d pair commits change the step of the frame after them",
          changed_steps,
          commits * TB_PAIRS
          ));
    check(moved >= TB_PAIRS * DFE_TAPS / 2, $sformatf("only %0d feedback taps away from zero", moved
          ));
  endtask
endclass
