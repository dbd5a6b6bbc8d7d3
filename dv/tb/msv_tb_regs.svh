// Register offsets and fields of the APB map

localparam bit [11:0] REG_ID = 12'h000;
localparam bit [11:0] REG_BUILD = 12'h004;
localparam bit [11:0] REG_STATUS = 12'h008;
localparam bit [11:0] REG_ADMIT_WINDOW = 12'h010;
localparam bit [11:0] REG_PREFETCH_ALLOW = 12'h014;
localparam bit [11:0] REG_WRITE_ALLOW = 12'h018;
localparam bit [11:0] REG_TRUNC_FRAC = 12'h01C;
localparam bit [11:0] REG_IRQ_STATUS = 12'h020;
localparam bit [11:0] REG_IRQ_ENABLE = 12'h024;
localparam bit [11:0] REG_TIMEBASE_LO = 12'h028;
localparam bit [11:0] REG_TIMEBASE_HI = 12'h02C;
localparam bit [11:0] REG_SLOT_COUNT = 12'h030;
localparam bit [11:0] REG_SLOT_TIME_LO = 12'h038;
localparam bit [11:0] REG_SLOT_TIME_HI = 12'h03C;
localparam bit [11:0] REG_TBJUMP_OLD_LO = 12'h040;
localparam bit [11:0] REG_TBJUMP_OLD_HI = 12'h044;
localparam bit [11:0] REG_TBJUMP_NEW_LO = 12'h048;
localparam bit [11:0] REG_TBJUMP_NEW_HI = 12'h04C;
localparam bit [11:0] REG_BUSERR_ADDR_LO = 12'h050;
localparam bit [11:0] REG_BUSERR_ADDR_HI = 12'h054;
localparam bit [11:0] REG_BUSERR_INFO = 12'h058;
localparam bit [11:0] REG_CNT_JOBS = 12'h060;
localparam bit [11:0] REG_CNT_DEADLINE_MISS = 12'h064;
localparam bit [11:0] REG_CNT_RELEASE_CONFLICT = 12'h068;
localparam bit [11:0] REG_CNT_DEFLATIONS = 12'h06C;
localparam bit [11:0] REG_CNT_TRUNCATIONS = 12'h070;

// Ring block r at 0x100 + 0x40 r
localparam bit [11:0] RING_DRING_BASE_LO = 12'h00;
localparam bit [11:0] RING_DRING_BASE_HI = 12'h04;
localparam bit [11:0] RING_DRING_SIZE = 12'h08;
localparam bit [11:0] RING_DRING_HEAD = 12'h0C;
localparam bit [11:0] RING_DRING_TAIL = 12'h10;
localparam bit [11:0] RING_CRING_BASE_LO = 12'h14;
localparam bit [11:0] RING_CRING_BASE_HI = 12'h18;
localparam bit [11:0] RING_CRING_SIZE = 12'h1C;
localparam bit [11:0] RING_CRING_HEAD = 12'h20;
localparam bit [11:0] RING_CRING_TAIL = 12'h24;
localparam bit [11:0] RING_CTRL = 12'h28;
localparam bit [11:0] RING_STATUS = 12'h2C;

localparam bit [31:0] ID_VALUE = 32'h4D53_5644;

// Interrupt bits
localparam int IRQ_JOB_DONE = 0;
localparam int IRQ_DEADLINE_MISS = 1;
localparam int IRQ_RELEASE_CONFLICT = 2;
localparam int IRQ_PARAM_ERROR = 3;
localparam int IRQ_RING_HALT = 4;
localparam int IRQ_BUS_ERROR = 5;
localparam int IRQ_RECORD_LOST = 6;
localparam int IRQ_TIMEBASE_JUMP = 7;

// Record outcomes and flags
localparam int OUTCOME_OK = 0;
localparam int OUTCOME_PARAM_ERROR = 1;
localparam int OUTCOME_RELEASE_CONFLICT = 2;
localparam int OUTCOME_LATE_INPUT = 3;
localparam int OUTCOME_INPUT_BUS_ERROR = 4;
localparam int OUTCOME_TIMEBASE_JUMP = 5;

localparam int FLAG_DEADLINE_MISS = 0;
localparam int FLAG_WRITE_BUS_ERROR = 1;
localparam int FLAG_WRITE_OVERRUN = 2;
localparam int FLAG_TIMEBASE_JUMP = 3;

// Output mask bits
localparam int OUT_SIGMA = 0;
localparam int OUT_V = 1;
localparam int OUT_U = 2;
localparam int OUT_GRAM = 3;

// AXI responses
localparam bit [1:0] RESP_OKAY = 2'b00;
localparam bit [1:0] RESP_SLVERR = 2'b10;
localparam bit [1:0] RESP_DECERR = 2'b11;

function automatic bit [11:0] ring_reg(int ring, bit [11:0] offset);
  return 12'h100 + 12'(ring) * 12'h40 + offset;
endfunction
