// ADC sample FIFO
module mz_adc_fifo
  import mz_pkg::*;
(
    input  logic    clk_i,
    input  logic    rst_ni,
    input  frame_t  frame_i,
    input  logic    in_reset_i,
    input  logic    adc_strobe_i,
    input  sample_t adc_data_i,
    output adc_rd_t rd_o,
    output logic    started_o,
    output logic    over_o,
    output logic    under_o
);

  localparam int unsigned PTR_W = $clog2(FIFO_DEPTH);

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [FIFO_CNT_W-1:0] count_t;
  typedef logic [OWED_W-1:0] owed_t;

  localparam count_t FULL_COUNT = count_t'(FIFO_DEPTH);
  localparam count_t START_COUNT = count_t'(ADC_START_LEVEL);
  localparam owed_t OWED_MAX = '1;
  localparam ptr_t LAST_PTR = ptr_t'(FIFO_DEPTH - 1);
  localparam sample_t SAMPLE_ZERO = '0;

  function automatic ptr_t ptr_next(ptr_t ptr);
    return (ptr == LAST_PTR) ? '0 : ptr + 1'b1;
  endfunction

  sample_t mem_q[FIFO_DEPTH];
  ptr_t rd_ptr_q;
  ptr_t wr_ptr_q;
  count_t count_q;
  owed_t discard_q;
  owed_t zero_q;
  logic started_q;

  // Read at a drain slot
  logic drain_phase1_q;
  logic drain_phase0_q;
  logic read_req;
  logic read_pop;
  logic read_empty;
  owed_t discard_read;
  count_t count_read;

  // Decode the drain slots one slot ahead
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_phase1_q <= 1'b0;
      drain_phase0_q <= 1'b0;
    end else begin
      drain_phase1_q <= (frame_i.slot == ADC_DRAIN1_SLOT - slot_t'(1));
      drain_phase0_q <= (frame_i.slot == ADC_DRAIN0_SLOT - slot_t'(1));
    end
  end
  assign read_req = started_q & ~in_reset_i & (drain_phase1_q | drain_phase0_q);
  assign read_pop = read_req & (count_q != '0);
  assign read_empty = read_req & (count_q == '0);
  assign discard_read = (read_empty && discard_q != OWED_MAX) ? discard_q + 1'b1 : discard_q;
  assign count_read = read_pop ? count_q - 1'b1 : count_q;

  assign rd_o.valid = read_req;
  assign rd_o.phase = drain_phase1_q;
  assign rd_o.sample = read_pop ? mem_q[rd_ptr_q] : SAMPLE_ZERO;

  // Write an owed zero. Zeros are owed only while the FIFO is full, so the
  // zero and the strobe sample never both find room in one cycle.
  logic   zero_push;
  owed_t  zero_owed;
  count_t count_owed;

  assign zero_push  = (zero_q != '0) & (count_read != FULL_COUNT);
  assign zero_owed  = zero_push ? zero_q - 1'b1 : zero_q;
  assign count_owed = zero_push ? count_read + 1'b1 : count_read;

  // Take, discard or drop the strobe sample
  logic strobe_req;
  logic strobe_discard;
  logic strobe_push;
  logic strobe_drop;

  assign strobe_req = adc_strobe_i & ~in_reset_i;
  assign strobe_discard = strobe_req & (discard_read != '0);
  assign strobe_push = strobe_req & ~strobe_discard & (zero_owed == '0) &
                       (count_owed != FULL_COUNT);
  assign strobe_drop = strobe_req & ~strobe_discard & ~strobe_push;

  assign over_o = strobe_drop;
  assign under_o = read_empty;

  // Store the sample
  logic write_en;
  sample_t write_data;

  assign write_en   = zero_push | strobe_push;
  assign write_data = zero_push ? SAMPLE_ZERO : adc_data_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mem_q <= '{default: '0};
    end else if (write_en) begin
      mem_q[wr_ptr_q] <= write_data;
    end
  end

  // Update pointers and counts
  logic   state_en;
  ptr_t   rd_ptr_d;
  ptr_t   wr_ptr_d;
  count_t count_d;
  owed_t  discard_d;
  owed_t  zero_d;

  assign state_en = in_reset_i | read_req | zero_push | strobe_req;

  always_comb begin
    if (in_reset_i) begin
      rd_ptr_d  = '0;
      wr_ptr_d  = '0;
      count_d   = '0;
      discard_d = '0;
      zero_d    = '0;
    end else begin
      rd_ptr_d  = read_pop ? ptr_next(rd_ptr_q) : rd_ptr_q;
      wr_ptr_d  = write_en ? ptr_next(wr_ptr_q) : wr_ptr_q;
      count_d   = strobe_push ? count_owed + 1'b1 : count_owed;
      discard_d = strobe_discard ? discard_read - 1'b1 : discard_read;
      zero_d    = (strobe_drop && zero_owed != OWED_MAX) ? zero_owed + 1'b1 : zero_owed;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q  <= '0;
      wr_ptr_q  <= '0;
      count_q   <= '0;
      discard_q <= '0;
      zero_q    <= '0;
    end else if (state_en) begin
      rd_ptr_q  <= rd_ptr_d;
      wr_ptr_q  <= wr_ptr_d;
      count_q   <= count_d;
      discard_q <= discard_d;
      zero_q    <= zero_d;
    end
  end

  // Start at a frame boundary with four samples held
  logic started_en;
  logic started_d;

  assign started_en = in_reset_i | (frame_i.last & ~started_q & (count_d >= START_COUNT));
  assign started_d  = ~in_reset_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
    end else if (started_en) begin
      started_q <= started_d;
    end
  end

  assign started_o = started_q;

endmodule
