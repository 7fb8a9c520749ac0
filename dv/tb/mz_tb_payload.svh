// Transmit payload source and receive payload sink

// Decides the beat of each window; tests extend it
class mz_tb_beat_policy;
  int unsigned max_gap = 8;
  int unsigned long_gap_percent = 5;
  int unsigned early_percent = 15;

  // Cycles from the first ready cycle to valid
  virtual function int unsigned gap(int pair, longint unsigned symbol);
    if ($urandom_range(99, 0) < long_gap_percent) return $urandom_range(26, 9);
    return $urandom_range(max_gap, 0);
  endfunction

  // A set bit withholds the beat of the symbol
  virtual function bit withhold(int pair, longint unsigned symbol);
    return 0;
  endfunction

  // A set bit raises valid before the window opens, with the last rate seen
  virtual function bit early(int pair);
    return $urandom_range(99, 0) < early_percent;
  endfunction

  // The beat, random bits above the rate included
  virtual function logic [5:0] beat(int pair, longint unsigned symbol, int bits);
    return 6'($urandom());
  endfunction
endclass

class mz_tb_payload;
  typedef enum {
    SRC_WAIT,
    SRC_GAP,
    SRC_OFFER,
    SRC_DONE
  } source_e;

  virtual mz_tb_if vif;
  mz_tb_beat_policy policy;
  source_e state[TB_PAIRS];
  int unsigned gap_left[TB_PAIRS];
  int last_bits[TB_PAIRS];
  logic valid_next[TB_PAIRS];
  logic [5:0] data_next[TB_PAIRS];
  bit early_offer[TB_PAIRS];
  bit early_drawn[TB_PAIRS];
  int unsigned rx_ready_percent = 70;
  bit rx_hold[TB_PAIRS];
  longint unsigned rx_beats[TB_PAIRS];

  function new(virtual mz_tb_if vif);
    this.vif = vif;
    policy   = new();
    for (int p = 0; p < TB_PAIRS; p++) begin
      state[p] = SRC_WAIT;
      last_bits[p] = 6;
      valid_next[p] = 0;
      data_next[p] = '0;
    end
  endfunction

  function void reset();
    for (int p = 0; p < TB_PAIRS; p++) begin
      state[p] = SRC_WAIT;
      valid_next[p] = 0;
      gap_left[p] = 0;
      early_offer[p] = 0;
      early_drawn[p] = 0;
    end
  endfunction

  function void offer(int pair, longint unsigned symbol, int bits, bit early);
    early_offer[pair] = early;
    valid_next[pair] = 1;
    data_next[pair] = policy.beat(pair, symbol, bits);
    state[pair] = SRC_OFFER;
  endfunction

  // Decide the next cycle from the cycle that ends now; symbol is the one
  // whose window is open in this frame
  function void sample (int pair, longint unsigned symbol);
    bit ready = vif.tx_payload_ready_o[pair] === 1'b1;
    bit valid = vif.tx_payload_valid_i[pair] === 1'b1;
    int bits = int'(vif.tx_payload_bits_o[pair]);

    if (vif.rx_payload_valid_o[pair] === 1'b1 && vif.rx_payload_ready_i[pair] === 1'b1) begin
      rx_beats[pair]++;
    end

    if (ready && valid) begin
      valid_next[pair] = 0;
      state[pair] = SRC_DONE;
      early_drawn[pair] = 0;
      return;
    end

    case (state[pair])
      SRC_WAIT: begin
        if (ready) begin
          last_bits[pair] = bits;
          if (policy.withhold(pair, symbol)) begin
            state[pair] = SRC_DONE;
          end else begin
            gap_left[pair] = policy.gap(pair, symbol);
            if (gap_left[pair] == 0) offer(pair, symbol, bits, 0);
            else state[pair] = SRC_GAP;
          end
        end else if (!early_drawn[pair]) begin
          early_drawn[pair] = 1;
          if (policy.early(pair)) offer(pair, symbol + 1, last_bits[pair], 1);
        end
      end
      SRC_GAP: begin
        if (!ready) begin
          state[pair] = SRC_WAIT;
        end else begin
          gap_left[pair]--;
          if (gap_left[pair] == 0) offer(pair, symbol, bits, 0);
        end
      end
      SRC_OFFER: begin
        // Withdraw an offer when its window closes, and now and then an early one
        if (!ready && (!early_offer[pair] || $urandom_range(99, 0) < 2)) begin
          valid_next[pair] = 0;
          state[pair] = SRC_WAIT;
          early_drawn[pair] = 0;
        end
      end
      default: begin
        if (!ready) begin
          state[pair] = SRC_WAIT;
          early_drawn[pair] = 0;
        end
      end
    endcase
  endfunction

  function void drive();
    for (int p = 0; p < TB_PAIRS; p++) begin
      vif.tx_payload_valid_i[p] = valid_next[p];
      vif.tx_payload_data_i[p]  = valid_next[p] ? data_next[p] : 6'($urandom());
      vif.rx_payload_ready_i[p] = !rx_hold[p] && $urandom_range(99, 0) < rx_ready_percent;
    end
  endfunction
endclass
