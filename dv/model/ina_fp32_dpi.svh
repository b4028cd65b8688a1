// Imports of the host fp32 arithmetic, which is written in C
import "DPI-C" function int unsigned ina_dpi_fp32_add(
  input int unsigned a,
  input int unsigned b
);
import "DPI-C" function void ina_dpi_fp32_twosum(
  input  int unsigned a,
  input  int unsigned b,
  output int unsigned s,
  output int unsigned e
);
