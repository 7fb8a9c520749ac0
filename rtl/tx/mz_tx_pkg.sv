// Transmitter local types
package mz_tx_pkg;

  // Kind of the symbol formed in a frame
  typedef enum logic [2:0] {
    KIND_SILENT = 3'd0,
    KIND_TRAIN  = 3'd1,
    KIND_EXPORT = 3'd2,
    KIND_MARKER = 3'd3,
    KIND_DATA   = 3'd4
  } tx_kind_e;

  // Export frame fields, in the order sent
  typedef enum logic [1:0] {
    FIELD_SYNC   = 2'd0,
    FIELD_HEADER = 2'd1,
    FIELD_COEF   = 2'd2,
    FIELD_CRC    = 2'd3
  } export_field_e;

  // Rates by bits per symbol
  localparam mz_pkg::bits_t BITS_PAM16 = mz_pkg::bits_t'(3);
  localparam mz_pkg::bits_t BITS_PAM32 = mz_pkg::bits_t'(4);
  localparam mz_pkg::bits_t BITS_PAM64 = mz_pkg::bits_t'(5);
  localparam mz_pkg::bits_t BITS_PAM128 = mz_pkg::bits_t'(6);

  localparam int unsigned EXPORT_COUNT_W = 10;
  localparam int unsigned MARKER_COUNT_W = 8;
  localparam int unsigned PRE_INDEX_W = $clog2(mz_pkg::PRE_TAPS);

endpackage
