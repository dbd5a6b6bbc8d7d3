// Types shared by the msv_dma submodules
package msv_dma_pkg;
  import msv_pkg::*;

  // Export table and prefetch queue
  localparam int unsigned EXP_ENTRIES = 8;
  localparam int unsigned EXP_IDX_W = $clog2(EXP_ENTRIES);
  localparam int unsigned PF_ENTRIES = JOB_SLOTS;
  localparam int unsigned PF_IDX_W = $clog2(PF_ENTRIES);

  // Burst geometry
  localparam int unsigned PAGE_BYTES = 4096;
  localparam int unsigned PAGE_BEATS = PAGE_BYTES / AXI_BEAT_BYTES;
  localparam int unsigned PAGE_BEATS_W = $clog2(PAGE_BEATS + 1);
  localparam int unsigned BEAT_SHIFT = $clog2(AXI_BEAT_BYTES);
  localparam int unsigned PAGE_SHIFT = $clog2(PAGE_BYTES);
  localparam int unsigned WLEN_W = $clog2(AXI_WR_BURST_MAX);
  localparam int unsigned ROW_BEATS_W = $clog2(ROW_PARTS + 1);
  localparam int unsigned BYTES_W = $clog2(AXI_BEAT_BYTES + 1);
  localparam int unsigned OUTSTANDING_W = $clog2(AXI_MAX_READS + 1);

  // Write bursts outstanding, as shares of the response tracker. Each export bank may hold five
  // and the records two, so a bank never waits for a tracker entry that another bank holds.
  // Responses still come back in issue order over all banks. Bursts of aborted exports leave
  // the shares, so the tracker holds five for every export entry and the records' two.
  localparam int unsigned WR_BANKS = EXPORT_BANKS;
  localparam int unsigned WR_BANK_W = EXPORT_BANK_W;
  localparam int unsigned WR_BANK_SHARE = 5;
  localparam int unsigned WR_RECORD_SHARE = 2;
  localparam int unsigned WR_SHARE_W = $clog2(WR_BANK_SHARE + 1);
  localparam int unsigned AXI_MAX_WRITES = EXP_ENTRIES * WR_BANK_SHARE + WR_RECORD_SHARE;
  localparam int unsigned WR_OUTSTANDING_W = $clog2(AXI_MAX_WRITES + 1);

  // Responses
  localparam logic [1:0] RESP_OKAY = 2'b00;

  // Bus error sources, as in BUSERR_INFO
  localparam logic [1:0] BUSERR_SRC_DESC = 2'd0;
  localparam logic [1:0] BUSERR_SRC_CHANNEL = 2'd1;
  localparam logic [1:0] BUSERR_SRC_EXPORT = 2'd2;
  localparam logic [1:0] BUSERR_SRC_RECORD = 2'd3;

  // AXI IDs
  localparam logic [AXI_ID_W-1:0] ID_DESC = AXI_ID_W'(0);
  localparam logic [AXI_ID_W-1:0] ID_CHAN = AXI_ID_W'(1);
  localparam logic [AXI_ID_W-1:0] ID_WRITE = AXI_ID_W'(0);

  // One write burst, from the scheduler to the AW, W and B paths
  typedef struct packed {
    logic record;
    logic [RING_W-1:0] ring;
    logic [EXP_IDX_W-1:0] entry;
    msv_export_e kind;
    logic bank;
    logic [ADDR_W-1:0] addr;
    logic [WLEN_W-1:0] len;
    logic [XBEAT_W-1:0] xbeat;
    logic [BYTES_W-1:0] last_bytes;
  } msv_dma_wburst_t;

  // Write burst bookkeeping until its response
  typedef struct packed {
    logic record;
    logic [RING_W-1:0] ring;
    logic [EXP_IDX_W-1:0] entry;
    logic [ADDR_W-1:0] addr;
  } msv_dma_btrack_t;

  // Channel read burst, where its beats land
  typedef struct packed {
    logic [RING_W-1:0] ring;
    logic [PF_IDX_W-1:0] entry;
    logic [CHBUF_ROW_W-1:0] row;
    logic [ROW_PART_W-1:0] part;
  } msv_dma_rinfo_t;

  // Low bytes of a beat enabled
  function automatic logic [AXI_STRB_W-1:0] strb_low(input logic [BYTES_W-1:0] bytes);
    logic [AXI_STRB_W-1:0] strb;
    for (int unsigned i = 0; i < AXI_STRB_W; i++) strb[i] = (BYTES_W'(i) < bytes);
    return strb;
  endfunction

endpackage
