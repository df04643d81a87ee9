// Nobeoka-ROC shared widths, fields, codes and register addresses
// Included inside every module body, so everything here is a localparam.

// Clock and link timing
localparam integer NBK_CLOCKS_PER_BIT = 4;
localparam integer NBK_BITS_PER_CHAR = 10;
localparam integer NBK_CLOCKS_PER_CHAR = 40;
localparam integer NBK_CHARS_PER_PACKET = 9;
localparam integer NBK_CLOCKS_PER_PACKET = 360;
localparam integer NBK_SYNC_STAGES = 2;

// Ports
localparam integer NBK_NUM_PORTS = 4;
localparam integer NBK_PORT_W = 2;
localparam [1:0] NBK_PORT_NORTH = 2'd0;
localparam [1:0] NBK_PORT_EAST = 2'd1;
localparam [1:0] NBK_PORT_SOUTH = 2'd2;
localparam [1:0] NBK_PORT_WEST = 2'd3;

// Time
localparam integer NBK_TIME_W = 32;
localparam integer NBK_RES_W = 16;
localparam integer NBK_EPOCH_W = 2;
localparam integer NBK_DRIFT_W = 8;
localparam integer NBK_MARKER_SHIFT = 24;
localparam integer NBK_G_CYCLES = 256;
localparam integer NBK_PROBE_ALL_HOLDOFF = 4096;
localparam integer NBK_LINK_RESET_CYCLES = 64;

// Channels and ADC
localparam integer NBK_NUM_CHANNELS = 64;
localparam integer NBK_CHANNEL_W = 6;
localparam integer NBK_CODE_W = 8;
localparam integer NBK_MAX_SAMPLES = 4;
localparam integer NBK_SAMPLE_W = 2;
localparam integer NBK_TRIM_W = 4;
localparam integer NBK_CHANNEL_FIFO_DEPTH = 4;
localparam integer NBK_RUN_COUNT_W = 10;
localparam integer NBK_RUN_SPAN_W = 17;

// Fine time, phase p of clk on clk_phase[p-1]
localparam integer NBK_PHASES = 4;
localparam integer NBK_CLK_PHASE_W = 3;
localparam integer NBK_FINE_W = 2;

// 8b10b control characters (K28.7 is never used)
localparam [7:0] NBK_K_IDLE = 8'hBC;       // K28.5, comma
localparam [7:0] NBK_K_SOP_HIT = 8'h3C;    // K28.1, comma
localparam [7:0] NBK_K_SOP_TAG = 8'hDC;    // K28.6
localparam [7:0] NBK_K_SOP_CTRL = 8'hFB;   // K27.7
localparam [7:0] NBK_K_SYNC = 8'h1C;       // K28.0
localparam [7:0] NBK_K_TRIG = 8'h5C;       // K28.2
localparam [7:0] NBK_K_PROBE_REPLY = 8'h7C; // K28.3
localparam [7:0] NBK_K_XON = 8'h9C;        // K28.4
localparam [7:0] NBK_K_XOFF = 8'hF7;       // K23.7
localparam [7:0] NBK_K_PROBE = 8'hFD;      // K29.7
localparam [7:0] NBK_K_PROBE_ALL = 8'hFE;  // K30.7

// K-group kinds reported by the receiver
localparam integer NBK_KGROUP_W = 3;
localparam [2:0] NBK_KGROUP_SYNC = 3'd0;
localparam [2:0] NBK_KGROUP_TRIG = 3'd1;
localparam [2:0] NBK_KGROUP_PROBE_REPLY = 3'd2;
localparam [2:0] NBK_KGROUP_PROBE = 3'd3;
localparam [2:0] NBK_KGROUP_PROBE_ALL = 3'd4;

// K-group field: d0 = value[7:0], d1 = value[15:8], d2 = {flow, id}, d3 = CRC-8
localparam integer NBK_FIELD_VALUE_W = 16;
localparam integer NBK_FIELD_ID_W = 7;
localparam integer NBK_FIELD_CHARS = 4;
localparam [15:0] NBK_AGE_MAX = 16'hFFFF;

// Port modes
localparam integer NBK_PORT_MODE_W = 2;
localparam [1:0] NBK_PORT_MODE_NORMAL = 2'd0;
localparam [1:0] NBK_PORT_MODE_LOOPBACK = 2'd1;
localparam [1:0] NBK_PORT_MODE_PRBS = 2'd2;

// Packet kinds, carried by the start-of-packet code and covered by the CRC
localparam integer NBK_KIND_W = 2;
localparam [1:0] NBK_KIND_CTRL = 2'd0;
localparam [1:0] NBK_KIND_HIT = 2'd1;
localparam [1:0] NBK_KIND_TAG = 2'd2;

// CRC-8, x^8 + x^2 + x + 1, initial value 0, most significant bit first
localparam [7:0] NBK_CRC_POLY = 8'h07;
localparam [7:0] NBK_CRC_INIT = 8'h00;

// Packet layout, common to every kind
localparam integer NBK_PACKET_W = 64;
localparam integer NBK_BODY_W = 44;         // packet bits 51:8
localparam integer NBK_PKT_HOP_HI = 63;
localparam integer NBK_PKT_HOP_LO = 59;
localparam integer NBK_PKT_CHIP_HI = 58;
localparam integer NBK_PKT_CHIP_LO = 52;
localparam integer NBK_PKT_CRC_HI = 7;
localparam integer NBK_PKT_CRC_LO = 0;
localparam integer NBK_HOP_W = 5;
localparam integer NBK_CHIP_ID_W = 7;
localparam [6:0] NBK_CHIP_ID_BROADCAST = 7'd127;
localparam [6:0] NBK_CHIP_ID_DEFAULT = 7'd126;

// Hit packet fields
localparam integer NBK_HIT_CHANNEL_HI = 51;
localparam integer NBK_HIT_CHANNEL_LO = 46;
localparam integer NBK_HIT_STAMP_HI = 45;
localparam integer NBK_HIT_STAMP_LO = 22;
localparam integer NBK_HIT_CODE_HI = 21;
localparam integer NBK_HIT_CODE_LO = 14;
localparam integer NBK_HIT_SAMPLE_HI = 13;
localparam integer NBK_HIT_SAMPLE_LO = 12;
localparam integer NBK_HIT_MULTI = 11;
localparam integer NBK_HIT_TRIG_HI = 10;
localparam integer NBK_HIT_TRIG_LO = 8;

// Hit packet fields with fine time
localparam integer NBK_HIT_FINE_HI = 11;  // untagged
localparam integer NBK_HIT_FINE_LO = 10;
localparam integer NBK_HIT_TAG_FINE_HI = 13;  // tagged
localparam integer NBK_HIT_TAG_FINE_LO = 12;

// Delta-coded stamps: hit packet formats, pair fields, loss marker bit
localparam integer NBK_HIT_FORMAT_HI = 9;
localparam integer NBK_HIT_FORMAT_LO = 8;
localparam integer NBK_HIT_FORMAT_W = 2;
localparam [1:0] NBK_FORMAT_SINGLE = 2'd0;
localparam [1:0] NBK_FORMAT_PAIR_TICKS = 2'd1;
localparam [1:0] NBK_FORMAT_PAIR_QUARTERS = 2'd2;
localparam integer NBK_PAIR_CHANNEL_A_HI = 51;
localparam integer NBK_PAIR_CHANNEL_A_LO = 46;
localparam integer NBK_PAIR_CODE_A_HI = 45;
localparam integer NBK_PAIR_CODE_A_LO = 38;
localparam integer NBK_PAIR_DELTA_A_HI = 37;
localparam integer NBK_PAIR_DELTA_A_LO = 31;
localparam integer NBK_PAIR_CHANNEL_B_HI = 30;
localparam integer NBK_PAIR_CHANNEL_B_LO = 25;
localparam integer NBK_PAIR_CODE_B_HI = 24;
localparam integer NBK_PAIR_CODE_B_LO = 17;
localparam integer NBK_PAIR_DELTA_B_HI = 16;
localparam integer NBK_PAIR_DELTA_B_LO = 10;
localparam integer NBK_DELTA_W = 7;
localparam integer NBK_PAIR_TIME_W = 26;  // stamp[23:0] x 4 + q
localparam integer NBK_PAIR_LIMIT = 15;  // pairs between single hit packets
localparam integer NBK_ERR_IN_STREAM = 22;  // error report bit set in a loss marker

// Control packet subtypes, bits 51:49, payload 48:8
localparam integer NBK_PKT_SUB_HI = 51;
localparam integer NBK_PKT_SUB_LO = 49;
localparam [2:0] NBK_SUB_TIME_MARKER = 3'd0;
localparam [2:0] NBK_SUB_SYNC_MARKER = 3'd1;
localparam [2:0] NBK_SUB_SUMMARY = 3'd2;
localparam [2:0] NBK_SUB_DROP_RUN = 3'd3;
localparam [2:0] NBK_SUB_REPLY = 3'd4;
localparam [2:0] NBK_SUB_ERROR = 3'd5;
localparam [2:0] NBK_SUB_COMMAND = 3'd6;
localparam [2:0] NBK_SUB_FLUSH = 3'd7;

// Time marker
localparam integer NBK_TMK_HIGH_HI = 48;
localparam integer NBK_TMK_HIGH_LO = 41;
localparam integer NBK_TMK_EPOCH_HI = 40;
localparam integer NBK_TMK_EPOCH_LO = 39;

// Sync marker
localparam integer NBK_SMK_DELTA_HI = 48;
localparam integer NBK_SMK_DELTA_LO = 17;
localparam integer NBK_SMK_SEQ_HI = 16;
localparam integer NBK_SMK_SEQ_LO = 10;
localparam integer NBK_SMK_EPOCH_HI = 9;
localparam integer NBK_SMK_EPOCH_LO = 8;

// Trigger summary
localparam integer NBK_SUM_ID_HI = 48;
localparam integer NBK_SUM_ID_LO = 42;
localparam integer NBK_SUM_LATE = 41;
localparam integer NBK_SUM_BUSY = 40;
localparam integer NBK_SUM_MISSED = 39;
localparam integer NBK_SUM_HITS_HI = 38;
localparam integer NBK_SUM_HITS_LO = 23;
localparam integer NBK_SUM_DROPS_HI = 22;
localparam integer NBK_SUM_DROPS_LO = 8;
localparam integer NBK_SUM_HITS_W = 16;
localparam integer NBK_SUM_DROPS_W = 15;

// Drop run
localparam integer NBK_RUN_FIRST_HI = 48;
localparam integer NBK_RUN_FIRST_LO = 25;
localparam integer NBK_RUN_COUNT_HI = 24;
localparam integer NBK_RUN_COUNT_LO = 15;
localparam integer NBK_RUN_BUFFER = 14;

// Register reply
localparam integer NBK_REPLY_ADDR_HI = 48;
localparam integer NBK_REPLY_ADDR_LO = 41;
localparam integer NBK_REPLY_DATA_HI = 40;
localparam integer NBK_REPLY_DATA_LO = 9;
localparam integer NBK_REPLY_ERROR = 8;

// Error report
localparam integer NBK_ERR_CLASS_HI = 48;
localparam integer NBK_ERR_CLASS_LO = 45;
localparam integer NBK_ERR_SOURCE_HI = 44;
localparam integer NBK_ERR_SOURCE_LO = 39;
localparam integer NBK_ERR_COUNT_HI = 38;
localparam integer NBK_ERR_COUNT_LO = 23;
localparam integer NBK_ERR_COUNT_W = 16;

// Command
localparam integer NBK_CMD_WRITE = 48;
localparam integer NBK_CMD_ADDR_HI = 47;
localparam integer NBK_CMD_ADDR_LO = 40;
localparam integer NBK_CMD_DATA_HI = 39;
localparam integer NBK_CMD_DATA_LO = 8;

// Route-change flush marker
localparam integer NBK_FLUSH_OLD_HI = 48;
localparam integer NBK_FLUSH_OLD_LO = 47;
localparam integer NBK_FLUSH_NEW_HI = 46;
localparam integer NBK_FLUSH_NEW_LO = 45;

// Error classes
localparam integer NBK_NUM_ERR_CLASSES = 16;
localparam integer NBK_ERR_CLASS_W = 4;
localparam integer NBK_ERR_SOURCE_W = 6;
localparam [3:0] NBK_ERR_CONV_TIMEOUT = 4'd0;
localparam [3:0] NBK_ERR_LATE_DONE = 4'd1;
localparam [3:0] NBK_ERR_CHANNEL_DROP = 4'd2;
localparam [3:0] NBK_ERR_BUFFER_DROP = 4'd3;
localparam [3:0] NBK_ERR_PACKET_CRC = 4'd4;
localparam [3:0] NBK_ERR_FIELD_CRC = 4'd5;
localparam [3:0] NBK_ERR_CODE = 4'd6;
localparam [3:0] NBK_ERR_HOP_KILL = 4'd7;
localparam [3:0] NBK_ERR_LOCK_LOST = 4'd8;
localparam [3:0] NBK_ERR_FAILOVER = 4'd9;
localparam [3:0] NBK_ERR_FIFO_OVERFLOW = 4'd10;
localparam [3:0] NBK_ERR_STALE_EPOCH = 4'd11;
localparam [3:0] NBK_ERR_RUN_SATURATED = 4'd12;
localparam [3:0] NBK_ERR_PRBS = 4'd13;
localparam [3:0] NBK_ERR_PACKET_ABORT = 4'd14;
localparam [3:0] NBK_ERR_TRIGGER = 4'd15;
localparam integer NBK_ERR_HOLDOFF_CYCLES = 4096;
// Most events of one class in one cycle, RUN_SATURATED from every channel
// and the hit buffer
localparam integer NBK_ERR_EVENT_MAX = NBK_NUM_CHANNELS + 1;
localparam integer NBK_ERR_EVENT_W = $clog2(NBK_ERR_EVENT_MAX + 1);

// Channel FIFO entry
localparam integer NBK_ENT_COUNT_LO = 0;
localparam integer NBK_ENT_COUNT_HI = 9;
localparam integer NBK_ENT_PAYLOAD_LO = 10;
localparam integer NBK_ENT_PAYLOAD_HI = 41;
localparam integer NBK_ENT_NSAMP_LO = 42;
localparam integer NBK_ENT_NSAMP_HI = 43;
localparam integer NBK_ENT_STAMP_LO = 44;
localparam integer NBK_ENT_STAMP_HI = 75;
localparam integer NBK_ENT_EPOCH_LO = 76;
localparam integer NBK_ENT_EPOCH_HI = 77;
localparam integer NBK_ENT_RUN = 78;
localparam integer NBK_ENT_W = 79;

// Channel FIFO entry with fine time
localparam integer NBK_ENT_Q_LO = 79;
localparam integer NBK_ENT_Q_HI = 80;
localparam integer NBK_ENT_FINE = 81;
localparam integer NBK_ENT_FINE_W = 82;

// Hit-path record, 64 bits, as written to the hit buffer
localparam integer NBK_REC_W = 64;
localparam integer NBK_REC_KIND_HI = 63;
localparam integer NBK_REC_KIND_LO = 62;
localparam integer NBK_REC_EPOCH_HI = 61;
localparam integer NBK_REC_EPOCH_LO = 60;
localparam integer NBK_REC_STAMP_HI = 59;
localparam integer NBK_REC_STAMP_LO = 28;
localparam integer NBK_REC_CHANNEL_HI = 27;
localparam integer NBK_REC_CHANNEL_LO = 22;
localparam integer NBK_REC_CODE_HI = 21;
localparam integer NBK_REC_CODE_LO = 14;
localparam integer NBK_REC_SAMPLE_HI = 13;
localparam integer NBK_REC_SAMPLE_LO = 12;
localparam integer NBK_REC_SPAN_HI = 26;
localparam integer NBK_REC_SPAN_LO = 10;
localparam integer NBK_REC_COUNT_HI = 9;
localparam integer NBK_REC_COUNT_LO = 0;
localparam integer NBK_REC_SEQ_HI = 27;
localparam integer NBK_REC_SEQ_LO = 21;
localparam integer NBK_REC_BUFFER_RUN = 27;
localparam integer NBK_REC_Q_HI = 11;  // hits only
localparam integer NBK_REC_Q_LO = 10;
localparam integer NBK_REC_FINE = 9;
localparam [1:0] NBK_REC_HIT = 2'd0;
localparam [1:0] NBK_REC_RUN = 2'd1;
localparam [1:0] NBK_REC_TIME_MARKER = 2'd2;
localparam [1:0] NBK_REC_SYNC_MARKER = 2'd3;

// Hit buffer
localparam integer NBK_BUFFER_DEPTH = 2048;
localparam integer NBK_BUFFER_ADDR_W = 11;
localparam integer NBK_BANK_ADDR_W = 10;
localparam integer NBK_BUFFER_RESERVED = 4;
localparam integer NBK_BUFFER_OUTPUT_STAGE = 3;
// Places of dropped sync markers the buffer keeps at once, and the width of
// the count of sync markers dropped at one place (saturating)
localparam integer NBK_LOST_PLACES = 4;
localparam integer NBK_LOST_W = 4;

// Trigger table
localparam integer NBK_TRIG_SLOTS = 8;
localparam integer NBK_TRIG_ID_W = 7;
localparam integer NBK_TRIG_DUP_WINDOW = 64;

// Readout modes and trigger sources
localparam [1:0] NBK_READOUT_STREAM = 2'd0;
localparam [1:0] NBK_READOUT_TRIGGERED = 2'd1;
localparam [1:0] NBK_READOUT_COMBINED = 2'd2;

// Router
localparam integer NBK_DATA_FIFO_PACKETS = 8;
localparam integer NBK_XOFF_LEVEL = 6;
localparam integer NBK_XON_LEVEL = 4;
localparam integer NBK_CMD_QUEUE_PACKETS = 4;
localparam integer NBK_CMD_XOFF_LEVEL = 2;
localparam integer NBK_CMD_XON_LEVEL = 1;
localparam integer NBK_FC_REFRESH_CHARS = 128;

// Register addresses
localparam integer NBK_ADDR_W = 8;
localparam integer NBK_REG_W = 32;
localparam [7:0] NBK_REG_ID_CODE = 8'h00;
localparam [7:0] NBK_REG_CHIP_ID = 8'h01;
localparam [7:0] NBK_REG_MODE = 8'h02;
localparam [7:0] NBK_REG_ACTION = 8'h03;
localparam [7:0] NBK_REG_ROUTE = 8'h04;
localparam [7:0] NBK_REG_COMMAND_MASK = 8'h05;
localparam [7:0] NBK_REG_CMD_ENABLE = 8'h06;
localparam [7:0] NBK_REG_PORT_MODE = 8'h07;
localparam [7:0] NBK_REG_PORT_TEST_TIME = 8'h08;
localparam [7:0] NBK_REG_LINK_RESET = 8'h09;
localparam [7:0] NBK_REG_WEIGHT = 8'h0A;
localparam [7:0] NBK_REG_HOP_LIMIT = 8'h0B;
localparam [7:0] NBK_REG_LOCK_CFG = 8'h0C;
localparam [7:0] NBK_REG_HORIZON = 8'h0D;
localparam [7:0] NBK_REG_LATENCY = 8'h0E;
localparam [7:0] NBK_REG_PRE = 8'h0F;
localparam [7:0] NBK_REG_POST = 8'h10;
localparam [7:0] NBK_REG_HOLDOFF = 8'h11;
localparam [7:0] NBK_REG_SAMPLES = 8'h12;
localparam [7:0] NBK_REG_CONV_TIMEOUT = 8'h13;
localparam [7:0] NBK_REG_PERIOD = 8'h14;
localparam [7:0] NBK_REG_INJ_TIME = 8'h15;
localparam [7:0] NBK_REG_INJ_CODE = 8'h16;
localparam [7:0] NBK_REG_INJ_MASK_LO = 8'h17;
localparam [7:0] NBK_REG_INJ_MASK_HI = 8'h18;
localparam [7:0] NBK_REG_CH_ENABLE_LO = 8'h19;
localparam [7:0] NBK_REG_CH_ENABLE_HI = 8'h1A;
localparam [7:0] NBK_REG_TEST_PULSE = 8'h1B;
localparam [7:0] NBK_REG_RUN_ROOM = 8'h1C;
localparam [7:0] NBK_REG_STATUS = 8'h1D;
localparam [7:0] NBK_REG_TIME = 8'h1E;
localparam [7:0] NBK_REG_SCRATCH = 8'h1F;
localparam [7:0] NBK_REG_TRIM_BASE = 8'h20;  // 8 registers, 8 channels each
localparam [7:0] NBK_REG_CH_SELECT = 8'h28;
localparam [7:0] NBK_REG_CH_HITS = 8'h29;
localparam [7:0] NBK_REG_CH_DROPS = 8'h2A;
localparam [7:0] NBK_REG_CH_TIMEOUTS = 8'h2B;
localparam [7:0] NBK_REG_CH_LATE_DONE = 8'h2C;
localparam [7:0] NBK_REG_BUF_DROPS = 8'h30;
localparam [7:0] NBK_REG_TRIG_ACCEPTED = 8'h31;
localparam [7:0] NBK_REG_TRIG_LATE = 8'h32;
localparam [7:0] NBK_REG_TRIG_BUSY = 8'h33;
localparam [7:0] NBK_REG_TRIG_MISSED = 8'h34;
localparam [7:0] NBK_REG_SYNC_COUNT = 8'h35;
localparam [7:0] NBK_REG_STALE = 8'h36;
localparam [7:0] NBK_REG_LAST_DELTA = 8'h37;
localparam [7:0] NBK_REG_HOLD_REFUSED = 8'h38;
localparam [7:0] NBK_REG_SYNC_BASE = 8'h39;
localparam [7:0] NBK_REG_PORT_BASE = 8'h40;  // 16 registers a port
localparam integer NBK_PORT_REG_STRIDE = 16;
localparam [3:0] NBK_PREG_CODE_ERR = 4'h0;
localparam [3:0] NBK_PREG_DISP_ERR = 4'h1;
localparam [3:0] NBK_PREG_CRC_ERR = 4'h2;
localparam [3:0] NBK_PREG_FIELD_ERR = 4'h3;
localparam [3:0] NBK_PREG_PRBS_ERR = 4'h4;
localparam [3:0] NBK_PREG_PKT_IN = 4'h5;
localparam [3:0] NBK_PREG_PKT_OUT = 4'h6;
localparam [3:0] NBK_PREG_XOFF_TIME = 4'h7;
localparam [3:0] NBK_PREG_DELAY = 4'h8;
localparam [3:0] NBK_PREG_DRIFT = 4'h9;
localparam [3:0] NBK_PREG_FIFO_OVERFLOW = 4'hA;
localparam [3:0] NBK_PREG_HOP_KILL = 4'hB;
localparam [3:0] NBK_PREG_LOCK_LOSS = 4'hC;
localparam [3:0] NBK_PREG_ABORT = 4'hD;
localparam [3:0] NBK_PREG_FIFO_LEVEL = 4'hE;
localparam [3:0] NBK_PREG_KCHAR_OUT = 4'hF;
localparam integer NBK_DELAY_ASYM = 16;
localparam integer NBK_DELAY_VALID = 17;
localparam integer NBK_DELAY_STALE = 18;

// Fine-time register addresses and fields
localparam [7:0] NBK_REG_FINE_SELECT = 8'h3A;
localparam [7:0] NBK_REG_FINE_COUNT_BASE = 8'h3C;  // FINE_COUNT0 to FINE_COUNT3
localparam integer NBK_MODE_FINE = 6;
localparam integer NBK_MODE_FINE_ACTIVE = 7;
localparam integer NBK_INJ_CODE_FINE_HI = 9;
localparam integer NBK_INJ_CODE_FINE_LO = 8;
localparam integer NBK_FINE_SELECT_CHANNEL_HI = 5;
localparam integer NBK_FINE_SELECT_CHANNEL_LO = 0;
localparam integer NBK_FINE_SELECT_ALL = 8;

// Delta-coded stamp register fields
localparam integer NBK_MODE_DELTA = 8;

// Register reset values
localparam [31:0] NBK_ID_CODE_VALUE = 32'h4E424B01;
localparam [31:0] NBK_RST_MODE = 32'h0000_0004;
localparam [31:0] NBK_RST_CMD_ENABLE = 32'h0000_000F;
localparam [31:0] NBK_RST_PORT_TEST_TIME = 32'h0010_0000;
localparam [31:0] NBK_RST_WEIGHT = 32'h0101_0101;
localparam [31:0] NBK_RST_HOP_LIMIT = 32'd31;
localparam [31:0] NBK_RST_LOCK_CFG = 32'h0401_0008;
localparam [31:0] NBK_RST_HORIZON = 32'd256;
localparam [31:0] NBK_RST_LATENCY = 32'd1024;
localparam [31:0] NBK_RST_PRE = 32'd64;
localparam [31:0] NBK_RST_POST = 32'd64;
localparam [31:0] NBK_RST_HOLDOFF = 32'd4;
localparam [31:0] NBK_RST_CONV_TIMEOUT = 32'd48;
localparam [31:0] NBK_RST_PERIOD = 32'd65536;
localparam [31:0] NBK_RST_CH_ENABLE = 32'hFFFF_FFFF;
localparam [31:0] NBK_RST_RUN_ROOM = 32'd16;

// Limits
localparam integer NBK_L_MAX = 8192;
localparam integer NBK_PRE_MAX = 4096;
localparam integer NBK_POST_MAX = 65535;
localparam integer NBK_L_W = 14;
localparam integer NBK_PRE_W = 13;
localparam integer NBK_POST_W = 16;
localparam integer NBK_H_W = 16;
