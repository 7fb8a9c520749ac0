// Symbol flips on the wire

import "DPI-C" function int mz_b2b_flip_load(input string path);
import "DPI-C" function void mz_b2b_flip_shaper_tap(
  input int j,
  input int value
);
import "DPI-C" function void mz_b2b_flip_symbol(
  input int     chip,
  input int     pair,
  input longint first_cycle,
  input int     sign
);
import "DPI-C" function longint mz_b2b_flip_far(
  input int     chip,
  input int     pair,
  input longint nominal_cycle,
  input longint offset
);
import "DPI-C" function int mz_b2b_flip_errors();
