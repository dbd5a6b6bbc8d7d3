// Block geometry of one lane at the current merge level
module msv_dc_geom
  import msv_pkg::*;
  import msv_dc_pkg::*;
(
    input  logic [ KIDX_W-1:0] lane,
    input  logic [LEVEL_W-1:0] level,
    input  logic [    K_W-1:0] k,
    output logic [    K_W-1:0] base,
    output logic [  POS_W-1:0] offset,
    output logic [    K_W-1:0] size,
    output logic [    K_W-1:0] half,
    output logic               merged,
    output logic               active
);

  logic [K_W-1:0] block;
  logic [K_W-1:0] remaining;

  assign block     = block_size(level);
  assign half      = block >> 1;
  assign base      = block_base(K_W'(lane), level);
  assign offset    = POS_W'(K_W'(lane) - base);
  assign remaining = (base < k) ? k - base : '0;
  assign size      = (remaining < block) ? remaining : block;
  assign merged    = (base + half) < k;
  assign active    = merged && (K_W'(offset) < size);

endmodule
