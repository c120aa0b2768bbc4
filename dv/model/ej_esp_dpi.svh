// esprit stages of the reference model, matrices row-major: v and v2 at a
// row stride of 16, ag at 8 and h at 4

import "DPI-C" function void ej_dpi_esp_tls(
  input int m,
  input int k,
  input int eigidx[4],
  input int v[256],
  output int ag[64],
  output int trace,
  output int angle1,
  output int sat
);

import "DPI-C" function void ej_dpi_esp_pen(
  input int k,
  input int idx2[16],
  input int v2[256],
  output int h[16],
  output int q,
  output int d,
  output int m_sel,
  output int sat
);

// nu in the order the iteration finds the eigenvalues
import "DPI-C" function void ej_dpi_esp_qr(
  input int k,
  input int h[16],
  output int nu[4],
  output int count,
  output int steps,
  output int cap,
  output int fewer,
  output int sat
);

// angle ascending, zero beyond nang
import "DPI-C" function void ej_dpi_esp_ang(
  input int k,
  input int m_sel,
  input int q,
  input int d,
  input int nu[4],
  input int count,
  output int angle[4],
  output int nang
);
