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

// STORE_FAULT of a field of element (row, col) of an ESPRIT job corrupted
// after its last write before read first of its word, and the read that
// reports it (-1 for none)
import "DPI-C" function int ej_dpi_store_flip_esp(
  input int field,
  input int row,
  input int col,
  input int m,
  input int sweeps,
  input int k,
  input int passes,
  input int sweeps2,
  input int first,
  output int read
);

// STORE_FAULT of read n of element (row, col) of an ESPRIT job served from
// word other
import "DPI-C" function int ej_dpi_store_misread_esp(
  input int row,
  input int col,
  input int other,
  input int m,
  input int sweeps,
  input int k,
  input int passes,
  input int sweeps2,
  input int read,
  input int v_parity_differs
);

// ESPRIT values of the last job given to ej_dpi_job or ej_dpi_job_inject,
// of arm 0 or 1 in a 2-D job
import "DPI-C" function void ej_dpi_job_esp(
  input int arm,
  output int ag[64],
  output int trace,
  output int v2[256],
  output int idx2[16],
  output int sweeps2,
  output int h[16],
  output int q,
  output int d,
  output int m_sel,
  output int nu[4],
  output int count,
  output int steps
);
