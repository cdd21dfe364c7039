// Register addresses and fields as the register table of the interface specification gives
// them, typed in for the testbench.

// GLB
localparam bit [15:0] REG_ID = 16'h0000;
localparam bit [15:0] REG_VERSION = 16'h0004;
localparam bit [15:0] REG_STATUS = 16'h0008;
localparam bit [15:0] REG_IRQ_STATUS = 16'h000C;
localparam bit [15:0] REG_IRQ_MASK = 16'h0010;
localparam bit [15:0] REG_COMMIT = 16'h0014;
localparam bit [15:0] REG_DOMAIN = 16'h0018;
localparam bit [15:0] REG_FORGET_TIME = 16'h0020;
localparam bit [15:0] REG_HOST_QUOTA = 16'h0024;
localparam bit [15:0] REG_GEN_RESERVE = 16'h0028;
localparam bit [15:0] REG_RING_LIMIT = 16'h002C;
localparam bit [15:0] REG_LOCAL_LIMIT = 16'h0030;
localparam bit [15:0] REG_HOLD_TIME = 16'h0040;
localparam bit [15:0] REG_IL0_QUOTA = 16'h0048;
localparam bit [15:0] REG_IL1_QUOTA = 16'h004C;

localparam bit [31:0] ID_VALUE = 32'h5253_5048;
localparam bit [31:0] VERSION_VALUE = 32'h0004_0000;
localparam int STATUS_INIT_DONE = 0;
localparam int STATUS_COMMIT_PENDING = 1;
localparam int STATUS_SWEEP_BUSY = 2;
localparam int IRQ_INIT_DONE = 0;
localparam int IRQ_COMMIT_DONE = 1;
localparam int IRQ_LINK_FAULT = 5;

// TIME
localparam bit [15:0] REG_TIME_STATUS = 16'h0100;
localparam bit [15:0] REG_TIME_SNAP = 16'h0104;
localparam bit [15:0] REG_TIME_SET = 16'h0108;
localparam bit [15:0] REG_TIME_SLEW = 16'h010C;
localparam bit [15:0] REG_SET_SEC_HI = 16'h0110;
localparam bit [15:0] REG_SET_SEC_LO = 16'h0114;
localparam bit [15:0] REG_SET_NS = 16'h0118;
localparam bit [15:0] REG_FREQ_ADJ = 16'h011C;
localparam bit [15:0] REG_SLEW_OFFSET = 16'h0120;
localparam bit [15:0] REG_SLEW_RATE = 16'h0124;
localparam bit [15:0] REG_SAMPLE_PERIOD = 16'h0128;
localparam bit [15:0] REG_PULSE_WIDTH = 16'h012C;
localparam bit [15:0] REG_SNAP_RES_HI = 16'h0140;
localparam bit [15:0] REG_SNAP_RES_LO = 16'h0144;
localparam bit [15:0] REG_SNAP_SEC_HI = 16'h0148;
localparam bit [15:0] REG_SNAP_SEC_LO = 16'h014C;
localparam bit [15:0] REG_SNAP_NS = 16'h0150;

// XG
localparam bit [15:0] REG_XG_CTRL = 16'h0200;
localparam bit [15:0] REG_XG_STATUS = 16'h0204;
localparam bit [15:0] REG_XG_LOCAL_FAULTS = 16'h0210;
localparam bit [15:0] REG_XG_REMOTE_FAULTS = 16'h0214;
localparam bit [15:0] REG_XG_TX_DRAINED = 16'h0218;

localparam bit [31:0] XG_ATTACH = 32'h1;
localparam int XG_LOCAL_FAULT = 0;
localparam int XG_REMOTE_FAULT = 1;
localparam int XG_IDLE = 2;
localparam int XG_RX_IN_RESET = 8;
localparam int XG_TX_IN_RESET = 9;

// PORT, at 0x1000 + port x 0x40
localparam bit [15:0] REG_PORT_CTRL = 16'h0000;
localparam bit [15:0] REG_NODE_ADDR_HI = 16'h0004;
localparam bit [15:0] REG_NODE_ADDR_LO = 16'h0008;
localparam bit [15:0] REG_ACTIVE_CTRL = 16'h0010;
localparam bit [15:0] REG_ACTIVE_ADDR_HI = 16'h0014;
localparam bit [15:0] REG_ACTIVE_ADDR_LO = 16'h0018;
localparam bit [15:0] REG_RX_LATENCY = 16'h0020;
localparam bit [15:0] REG_TX_LATENCY = 16'h0024;
localparam bit [15:0] REG_LINK_DELAY = 16'h0028;
localparam bit [15:0] REG_PORT_STATUS_OFFSET = 16'h002C;
localparam bit [15:0] REG_FORMER_CLOCK_ID = 16'h0030;  // up to revision 2.0, 0x030 to 0x03C
localparam int PORT_STATUS_LINK_DELAY_VALID = 2;

localparam bit [31:0] CTRL_ENABLE = 32'h0001;
localparam bit [31:0] CTRL_CUT_THROUGH = 32'h0002;
localparam bit [31:0] CTRL_PTP_TO_HOST = 32'h0004;
localparam bit [31:0] CTRL_LAN = 32'h0008;
localparam int CTRL_MODE_LSB = 4;
localparam int CTRL_PRIO_LSB = 8;
localparam int CTRL_NET_ID_LSB = 12;
localparam bit [31:0] CTRL_MASK = 32'h0000_777F;

// PDELAY, and PDELAY_PORT at 0x4100 + port x 0x20
localparam bit [15:0] REG_PD_CTRL = 16'h4000;
localparam bit [15:0] REG_PD_INTERVAL = 16'h4004;
localparam bit [15:0] REG_PD_FILTER = 16'h4008;
localparam bit [15:0] REG_PD_LOST_LIMIT = 16'h400C;
localparam bit [15:0] REG_PD_VALID = 16'h4010;
localparam bit [15:0] REG_PD_DELAY = 16'h0000;
localparam bit [15:0] REG_PD_SAMPLE = 16'h0004;
localparam bit [15:0] REG_PD_REQ_SENT = 16'h0008;
localparam bit [15:0] REG_PD_RESP_RCVD = 16'h000C;
localparam bit [15:0] REG_PD_RESP_MISSED = 16'h0010;
localparam bit [15:0] REG_PD_TWO_STEP = 16'h0014;
localparam bit [15:0] REG_PD_RESP_SENT = 16'h0018;
localparam bit [15:0] REG_PD_MULTI_RESP = 16'h001C;
localparam int PD_CTRL_OVERRIDE_LSB = 8;
// PROXY
localparam bit [15:0] REG_PROXY_CTRL = 16'h3000;
localparam bit [15:0] REG_PROXY_FORGET = 16'h3004;
localparam bit [15:0] REG_PROXY_INDEX = 16'h3008;
localparam bit [15:0] REG_PROXY_ENTRY_HI = 16'h300C;
localparam bit [15:0] REG_PROXY_ENTRY_LO = 16'h3010;
localparam bit [15:0] REG_PROXY_ENTRY_AGE = 16'h3014;
localparam bit [15:0] REG_PROXY_LEARN_MISS = 16'h3018;
localparam bit [15:0] REG_PROXY_OVERFLOW = 16'h301C;

localparam bit [31:0] PROXY_CLEAR_ALL = 32'h1;
localparam bit [31:0] PROXY_CLEAR_PAIR0 = 32'h2;
localparam bit [31:0] PROXY_CLEAR_PAIR1 = 32'h4;
localparam bit [31:0] PROXY_CLEAR_ENTRY = 32'h8;
localparam int PROXY_ENTRY_PAIR = 16;
localparam int PROXY_ENTRY_VALID = 31;
localparam bit [31:0] PROXY_FORGET_RESET = 32'h5968;

// SUP
localparam bit [15:0] REG_SUP_CTRL = 16'h5000;
localparam bit [15:0] REG_SUP_INTERVAL = 16'h5004;
localparam bit [15:0] REG_SUP_DST = 16'h5008;
localparam bit [15:0] REG_SUP_TO_HOST = 16'h500C;
localparam bit [15:0] REG_SUP_SENT0 = 16'h5010;
localparam bit [15:0] REG_SUP_SENT1 = 16'h5014;
localparam bit [15:0] REG_SUP_LATE = 16'h5018;

// CNT, at 0x2000 + port x 0x80
localparam int CNT_RX_GOOD = 0;
localparam int CNT_RX_FCS_ERR = 1;
localparam int CNT_RX_GMII_ERR = 2;
localparam int CNT_RX_RUNT = 3;
localparam int CNT_RX_OVERSIZE = 4;
localparam int CNT_RX_OVERFLOW = 5;
localparam int CNT_TX_FRAMES = 6;
localparam int CNT_TX_UNDERRUN = 7;
localparam int CNT_TX_ERRORED = 8;
localparam int CNT_UNIQUE = 9;
localparam int CNT_DUPLICATE = 10;
localparam int CNT_WRONG_LAN = 11;
localparam int CNT_ERRORED = 12;
localparam int CNT_OWN = 13;
localparam int CNT_DROP_CREDIT = 14;
localparam int CNT_DROP_NOCELL = 15;
localparam int CNT_DROP_QUOTA = 16;
localparam int CNT_TRUNCATED = 17;
localparam int CNT_DROP_FULL = 18;
localparam int CNT_DROP_FLUSH = 19;
localparam int CNT_RX_RESET_LOST = 20;
localparam int CNT_TX_RESET_DROP = 21;
localparam int CNT_STEP_TIMEOUT = 22;
localparam int CNT_STEP_ORPHAN = 23;
localparam int CNT_STEP_NOSLOT = 24;
localparam int CNT_SUPERVISION_RX = 25;
localparam int NUM_COUNTERS = 26;
localparam int CNT_LINK_TAGGED = 26;  // interlinks only, read on its own

localparam string COUNTER_NAMES[NUM_COUNTERS] = '{
    "RX_GOOD",
    "RX_FCS_ERR",
    "RX_GMII_ERR",
    "RX_RUNT",
    "RX_OVERSIZE",
    "RX_OVERFLOW",
    "TX_FRAMES",
    "TX_UNDERRUN",
    "TX_ERRORED",
    "UNIQUE",
    "DUPLICATE",
    "WRONG_LAN",
    "ERRORED",
    "OWN",
    "DROP_CREDIT",
    "DROP_NOCELL",
    "DROP_QUOTA",
    "TRUNCATED",
    "DROP_FULL",
    "DROP_FLUSH",
    "RX_RESET_LOST",
    "TX_RESET_DROP",
    "STEP_TIMEOUT",
    "STEP_ORPHAN",
    "STEP_NOSLOT",
    "SUPERVISION_RX"
};

// Residence counter units per core cycle: 2.5 ns x 2^16
localparam longint RES_PER_CYCLE = 163840;

function automatic bit [15:0] port_reg(int port, bit [15:0] offset);
  return 16'h1000 + 16'(port * 'h40) + offset;
endfunction

function automatic bit [15:0] pd_port_reg(int port, bit [15:0] offset);
  return 16'h4100 + 16'(port * 'h20) + offset;
endfunction

function automatic bit [15:0] counter_reg(int port, int counter);
  return 16'h2000 + 16'(port * 'h80) + 16'(counter * 4);
endfunction


// SERVO
localparam bit [15:0] REG_SERVO_CTRL = 16'h4800;
localparam bit [15:0] REG_SERVO_GM_HI = 16'h4804;
localparam bit [15:0] REG_SERVO_GM_LO = 16'h4808;
localparam bit [15:0] REG_SERVO_WINDOW = 16'h480C;
localparam bit [15:0] REG_SERVO_KP = 16'h4810;
localparam bit [15:0] REG_SERVO_KI = 16'h4814;
localparam bit [15:0] REG_SERVO_PHASE_LIMIT = 16'h4818;
localparam bit [15:0] REG_SERVO_FREQ_LIMIT = 16'h481C;
localparam bit [15:0] REG_SERVO_OFFSET = 16'h4820;
localparam bit [15:0] REG_SERVO_FREQ = 16'h4824;
localparam bit [15:0] REG_SERVO_SAMPLES = 16'h4828;
localparam bit [15:0] REG_SERVO_PAIRS = 16'h482C;
localparam bit [15:0] REG_SERVO_FU_LOST = 16'h4830;
localparam bit [15:0] REG_SERVO_LARGE = 16'h4834;
localparam bit [15:0] REG_SERVO_STEPS = 16'h4838;
localparam bit [15:0] REG_SERVO_BAD_ORIGIN = 16'h483C;

localparam bit [31:0] SERVO_ENABLE = 32'h0001;
localparam bit [31:0] SERVO_STEP = 32'h0002;
localparam bit [31:0] SERVO_ANY_GM = 32'h0004;
localparam bit [31:0] SERVO_FROM_BMC = 32'h0008;
localparam int SERVO_PORTS_LSB = 8;
localparam int SERVO_DOMAIN_LSB = 16;
localparam int SERVO_KI_SHIFT_LSB = 16;

// BMC
localparam bit [15:0] REG_BMC_CTRL = 16'h4900;
localparam bit [15:0] REG_BMC_DATASET = 16'h490C;
localparam bit [15:0] REG_BMC_VARIANCE = 16'h4910;
localparam bit [15:0] REG_BMC_TICK = 16'h4914;
localparam bit [15:0] REG_BMC_QUAL = 16'h4918;
localparam bit [15:0] REG_BMC_TIMEOUT = 16'h491C;
localparam bit [15:0] REG_BMC_HOLDOFF = 16'h4920;
localparam bit [15:0] REG_BMC_SWEEP = 16'h4924;
localparam bit [15:0] REG_BMC_BUCKET = 16'h4928;
localparam bit [15:0] REG_BMC_STATE = 16'h492C;
localparam bit [15:0] REG_BMC_GM_HI = 16'h4930;
localparam bit [15:0] REG_BMC_GM_LO = 16'h4934;
localparam bit [15:0] REG_BMC_TAKEN = 16'h4938;
localparam bit [15:0] REG_BMC_RATE_DROPS = 16'h493C;
localparam bit [15:0] REG_BMC_CHANGES = 16'h4940;
localparam bit [15:0] REG_BMC_GM_CHANGES = 16'h4944;

localparam bit [31:0] BMC_ENABLE = 32'h0001;
localparam bit [31:0] BMC_SLAVE_ONLY = 32'h0002;
localparam int BMC_PORTS_LSB = 8;
localparam int BMC_DOMAIN_LSB = 16;
localparam int BMC_GRANDMASTER = 24;

localparam int STATE_DISABLED = 0;
localparam int STATE_LISTENING = 1;
localparam int STATE_MASTER = 2;
localparam int STATE_SLAVE = 3;
localparam int STATE_PASSIVE = 4;
localparam string PORT_STATE_NAMES[5] = '{"DISABLED", "LISTENING", "MASTER", "SLAVE", "PASSIVE"};

// GEN
localparam bit [15:0] REG_GEN_CTRL = 16'h4A00;
localparam bit [15:0] REG_GEN_SYNC_PERIOD = 16'h4A04;
localparam bit [15:0] REG_GEN_ANNOUNCE_PERIOD = 16'h4A08;
localparam bit [15:0] REG_GEN_DST_MAC_HI = 16'h4A0C;
localparam bit [15:0] REG_GEN_DST_MAC_LO = 16'h4A10;
localparam bit [15:0] REG_GEN_SRC_MAC_HI = 16'h4A14;
localparam bit [15:0] REG_GEN_SRC_MAC_LO = 16'h4A18;
localparam bit [15:0] REG_GEN_ANNOUNCE = 16'h4A1C;
localparam bit [15:0] REG_GEN_TIME_SOURCE = 16'h4A20;
localparam bit [15:0] REG_GEN_SYNC_SENT = 16'h4A24;
localparam bit [15:0] REG_GEN_ANNOUNCE_SENT = 16'h4A28;
localparam bit [15:0] REG_GEN_LATE = 16'h4A2C;
localparam bit [15:0] REG_GEN_FOLLOW_UP_SENT = 16'h4A30;

// CLOCK
localparam bit [15:0] REG_CLOCK_ID_HI = 16'h4B00;
localparam bit [15:0] REG_CLOCK_ID_LO = 16'h4B04;
localparam bit [15:0] REG_ACTIVE_CLOCK_ID_HI = 16'h4B08;
localparam bit [15:0] REG_ACTIVE_CLOCK_ID_LO = 16'h4B0C;
localparam bit [15:0] REG_CLOCK_COMMIT = 16'h4B10;

localparam bit [31:0] GEN_ENABLE = 32'h0001;
localparam bit [31:0] GEN_TWO_STEP = 32'h0002;
localparam int GEN_TRANSPORT_LSB = 4;
localparam int GEN_SYNC_LOG_LSB = 8;
localparam int GEN_ANNOUNCE_LOG_LSB = 16;
localparam int GEN_DOMAIN_LSB = 24;
