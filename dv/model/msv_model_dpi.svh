// Massa-SVD transaction model, DPI-C imports
`ifndef MSV_MODEL_DPI_SVH
`define MSV_MODEL_DPI_SVH

// Status returned by every call
localparam int MSV_MODEL_OK = 0;
localparam int MSV_MODEL_BAD_ARGS = -1;

import "DPI-C" function int msv_model_set_build(
  input int m_max,
  input int k_max
);

import "DPI-C" function int msv_model_latency(
  input int m,
  input int k,
  input int t,
  input int iters,
  input int stage
);

import "DPI-C" function int msv_model_refl_written(
  input int k,
  input int word
);

import "DPI-C" function int msv_model_dc_deflations(input int level);

import "DPI-C" function int msv_model_dc_rotations(
  input int level,
  input int step
);

import "DPI-C" msv_dpi_stage_gram = function int msv_model_stage_gram(
  input int m,
  input int k,
  input int h[],
  output int gram[]);

import "DPI-C" msv_dpi_stage_hh = function int msv_model_stage_hh(
  input  int k,
  input  int gram [],
  output int tdiag[],
  output int toff [],
  output int refl []);

import "DPI-C" msv_dpi_stage_dc = function int msv_model_stage_dc(
  input int k,
  input int iters,
  input int tdiag[],
  input int toff[],
  output int lambda[],
  output int qd[],
  output int ndefl);

import "DPI-C" msv_dpi_stage_back = function int msv_model_stage_back(
  input int k,
  input int t,
  input int trunc_frac,
  input int lambda[],
  input int qd[],
  input int refl[],
  output int sigma[],
  output int inv_sigma[],
  output int v[],
  output int rank);

import "DPI-C" msv_dpi_stage_ub = function int msv_model_stage_ub(
  input int m,
  input int k,
  input int t,
  input int u_int16,
  input int h[],
  input int v[],
  input int inv_sigma[],
  output int u[],
  output int u_scale[]);

import "DPI-C" msv_dpi_job = function int msv_model_job(
  input int m,
  input int k,
  input int t,
  input int iters,
  input int trunc_frac,
  input int u_int16,
  input int h[],
  output int gram[],
  output int sigma[],
  output int inv_sigma[],
  output int v[],
  output int u[],
  output int u_scale[],
  output int rank,
  output int ndefl);

`endif
