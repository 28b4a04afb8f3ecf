// =============================================================================
// nsk_pkg.sv : shared build constants, frame fields and types
// =============================================================================

package nsk_pkg;

  // ===========================================================================
  // Build parameters
  // ===========================================================================

  localparam int LARGE_NUM_PORTS    = 47;
  localparam int LARGE_NUM_DOMAINS  = 8;
  localparam int LARGE_REPLY_WORDS  = 2048;
  localparam int LARGE_REPLY_WINDOW = 32;

  localparam int SMALL_NUM_PORTS    = 11;
  localparam int SMALL_NUM_DOMAINS  = 4;
  localparam int SMALL_REPLY_WORDS  = 512;
  localparam int SMALL_REPLY_WINDOW = 32;

  // Fields sized for eight domains carry zeros above NUM_DOMAINS in small builds
  localparam int MAX_DOMAINS        = 8;
  localparam int MAX_PORTS          = 47;
  localparam int PORT_IDX_W         = 6;
  localparam int DOM_IDX_W          = 3;

  // ===========================================================================
  // Clocking and latency
  // ===========================================================================

  localparam int WORD_W             = 40;
  localparam int FRAME_W            = 80;
  localparam int WORDS_PER_FRAME    = 2;
  localparam int HUB_LATENCY        = 16;   // core cycles, upstream capture to downstream launch
  localparam int FINE_W             = 8;    // transmit interpolator code, T/256 steps
  localparam int FINE_STEPS         = 256;
  localparam int EQ_DEPTH_W         = 6;    // equalization depth in frames
  localparam int EQ_FRAMES          = 64;
  localparam int EQ_LEAD_FRAMES     = 64;   // minimum lead of a scheduled update
  localparam int EQ_SIZE_W          = 2;    // step size, 1 to 3 codes
  localparam int EQ_SIZE_RESET      = 2;
  localparam int EQ_SPACING_W       = 16;   // frames between steps
  localparam int EQ_SPACING_RESET   = 1024;
  localparam int EQ_SPACING_MIN     = 128;
  localparam int EQ_STEPS_W         = 9;    // steps of one series, 0 to 511
  localparam int EQ_WALK_W          = 11;   // signed walk of a series in codes
  localparam int EQ_CARRY_WAIT      = 64;   // frames a downward carry may wait after its own
  localparam int EQ_OFFSET_LIMIT    = 576;  // highest predicted capture offset of a walk
  localparam int EQ_CAL_LEAD        = 104;  // lead of a calibration request
  localparam int FRAME_COUNT_W      = 48;
  localparam int LANE_COUNT_W       = 16;   // frame count bits a transmit lane keeps

  // DDMTD: helper clock is 239/240 of the core clock
  localparam int DDMTD_N            = 239;
  localparam int DDMTD_COUNT_W      = 8;
  localparam int PHASE_FRAC_W       = 8;
  localparam int PHASE_W            = DDMTD_COUNT_W + PHASE_FRAC_W;

  // Phase (T/239 counts with PHASE_FRAC_W fraction bits) to T/256 units:
  // multiply by ceil(2^24 / 239), then shift by 24; floor, exact below 2^16
  localparam logic [16:0] PHASE_SUB_MULT  = 17'd70198;
  localparam int          PHASE_SUB_SHIFT = 24;

  // Sub-cycle time in T/256 units, as used by calibration
  localparam int SUBCYCLE_W         = 8;
  localparam int CAP_OFFSET_W       = 10;   // capture offset, held cycle included
  localparam int RTT_W              = 24;   // round trip in T/256 units
  localparam int CAL_FRAC_W         = 4;    // fraction bits of target and one-way delay

  // ===========================================================================
  // Frame layout
  // ===========================================================================

  // Both directions: header in word 0 bits [39:36], CRC in word 1 bits [15:0]
  localparam logic [3:0]  FRAME_HEADER    = 4'b0101;
  localparam int          HEADER_W        = 4;
  localparam int          CRC_W           = 16;
  localparam logic [15:0] CRC_POLY        = 16'h1021;
  localparam int          PAYLOAD_W       = 60;

  // Whitening pattern, applied to frame bits [75:16] before the CRC
  localparam logic [PAYLOAD_W-1:0] WHITEN_PATTERN = 60'hB4E_1D2C_96A5_3F0D;

  // Downstream frame, parent to hub and hub to endpoint
  //   [79:76] header          [75:68] command code   [67:60] domain mask
  //   [59:54] grant count     [53:51] shared kind    [50:16] shared payload
  //   [15:0]  CRC
  localparam int DN_FC_MSB          = 75;
  localparam int DN_CREDIT_MSB      = 59;
  localparam int DN_KIND_MSB        = 53;
  localparam int DN_PAYLOAD_MSB     = 50;
  localparam int DN_PAYLOAD_W       = 35;

  // Upstream frame, endpoint or hub to parent
  //   word 0: [79:76] header   [75:68] throttled   [67:60] fill level
  //           [59:57] fill domain   [56:54] shared kind   [53:40] payload [21:8]
  //   word 1: [39:32] almost-full   [31:24] error   [23:16] payload [7:0]
  //           [15:0]  CRC
  localparam int UP_PAYLOAD_W       = 22;

  localparam int CMD_W              = 16;
  localparam int CODE_W             = 8;
  localparam int CREDIT_W           = 6;    // grant count modulo 64
  localparam int KIND_W             = 3;

  typedef logic [MAX_DOMAINS-1:0] dmask_t;
  typedef logic [CODE_W-1:0]      code_t;

  typedef struct packed {
    code_t  code;
    dmask_t mask;
  } cmd_t;

  typedef enum logic [KIND_W-1:0] {
    DN_KIND_IDLE         = 3'd0,
    DN_KIND_TIME         = 3'd1,
    DN_KIND_CMDS         = 3'd2,
    DN_KIND_ECHO_REQ     = 3'd3,
    DN_KIND_SC_HEAD      = 3'd4,
    DN_KIND_SC_BODY      = 3'd5,
    DN_KIND_CREDIT_RESET = 3'd6,
    DN_KIND_RSVD7        = 3'd7
  } dn_kind_e;

  typedef enum logic [KIND_W-1:0] {
    UP_KIND_IDLE         = 3'd0,
    UP_KIND_ECHO_REPLY   = 3'd1,
    UP_KIND_REPLY_HEAD   = 3'd2,
    UP_KIND_CREDIT_ACK   = 3'd3,
    UP_KIND_REPLY_BODY0  = 3'd4,
    UP_KIND_REPLY_BODY1  = 3'd5,
    UP_KIND_REPLY_BODY2  = 3'd6,
    UP_KIND_REPLY_BODY3  = 3'd7
  } up_kind_e;

  // A reply body sets kind bit 2 and carries reply data [23:22] in kind [1:0]
  localparam int UP_KIND_BODY_BIT   = 2;

  // Decoded downstream frame, after whitening removal
  typedef struct packed {
    cmd_t                    fc;
    logic [CREDIT_W-1:0]     credit;
    dn_kind_e                kind;
    logic [DN_PAYLOAD_W-1:0] payload;
  } dn_frame_t;

  // Decoded upstream frame, after whitening removal
  typedef struct packed {
    dmask_t                  throttled;
    logic [7:0]              fill;
    logic [DOM_IDX_W-1:0]    fill_dom;
    up_kind_e                kind;
    logic [UP_PAYLOAD_W-1:0] payload;
    dmask_t                  almost_full;
    dmask_t                  error;
  } up_frame_t;

  // Shared slot contents of a downstream frame
  typedef struct packed {
    dn_kind_e                kind;
    logic [DN_PAYLOAD_W-1:0] payload;
  } dn_shared_t;

  // Shared slot contents of an upstream frame
  typedef struct packed {
    up_kind_e                kind;
    logic [UP_PAYLOAD_W-1:0] payload;
  } up_shared_t;

  // ===========================================================================
  // Command codes
  // ===========================================================================

  localparam code_t CODE_NONE          = 8'h00;
  localparam code_t CODE_THROTTLE_ON   = 8'h01;
  localparam code_t CODE_THROTTLE_OFF  = 8'h02;
  localparam code_t CODE_FIFO_CLEAR    = 8'h03;
  localparam code_t CODE_TIME_SYNC     = 8'h04;
  localparam code_t CODE_RSVD_LAST     = 8'h0F;
  localparam code_t CODE_GENERIC_FIRST = 8'h10;
  localparam code_t CODE_GENERIC_LAST  = 8'hFF;

  localparam dmask_t MASK_ALL_DOMAINS  = 8'hFF;

  // Command positions in one frame
  localparam int NUM_POSITIONS         = 3;
  localparam int POS_FC_SLOT           = 0;   // fast-control slot
  localparam int POS_SHARED_A          = 1;   // shared slot, first command
  localparam int POS_THROTTLE          = 2;   // shared slot, reserved for throttle on

  // Shared-slot command payload: [34:19] position 1, [18:3] position 2
  localparam int CMDS_POS1_MSB         = 34;
  localparam int CMDS_POS2_MSB         = 18;

  // ===========================================================================
  // Time messages and timed commands
  // ===========================================================================

  localparam int TIME_MSG_LSB          = 13;  // message carries count [47:13]
  localparam int TIMEQ_DEPTH           = 64;

  typedef struct packed {
    logic [FRAME_COUNT_W-1:0] fire_frame;
    cmd_t                     cmd;
  } timed_cmd_t;

  // ===========================================================================
  // Echo
  // ===========================================================================

  localparam int ECHO_ID_W             = 4;
  localparam int ECHO_TURN_W           = 18;  // far-end turnaround in T/256 units
  localparam int ECHO_TURNAROUND       = 16;  // hub answer delay in core cycles

  // Downstream echo request payload: [34:31] id, rest zero
  // Upstream echo reply payload:     [21:18] id, [17:0] turnaround in T/256 units

  // ===========================================================================
  // Slow control
  // ===========================================================================

  localparam int ROUTE_HOP_W           = 6;
  localparam logic [ROUTE_HOP_W-1:0] ROUTE_SELF = 6'd63;
  localparam int TAG_W                 = 4;
  localparam int GEN_W                 = 2;
  localparam int SEQ_W                 = 5;
  localparam int OP_W                  = 4;
  localparam int STATUS_W              = 3;
  localparam int SC_ADDR_W             = 32;
  localparam int SC_DATA_W             = 32;
  localparam int REQ_POOL              = 16;
  localparam int MAX_QUOTA             = 16;
  localparam int REG_ADDR_W            = 12;

  typedef enum logic [OP_W-1:0] {
    OP_NOP        = 4'd0,
    OP_READ       = 4'd1,
    OP_WRITE      = 4'd2,
    OP_READ_BLOCK = 4'd3
  } sc_op_e;

  typedef enum logic [STATUS_W-1:0] {
    ST_OK          = 3'd0,
    ST_OK_MORE     = 3'd1,
    ST_TIMEOUT     = 3'd2,
    ST_LINK_DOWN   = 3'd3,
    ST_PORT_DOWN   = 3'd4,
    ST_BAD_ROUTE   = 3'd5,
    ST_ADDR_ERROR  = 3'd6,
    ST_BAD_OP      = 3'd7
  } sc_status_e;

  // Request as carried in three downstream frames
  //   head   [34:29] hop 0   [28:23] hop 1   [22:20] domain   [19:16] tag
  //          [15:14] generation   [13:10] operation   [9:0] address [31:22]
  //   body 0 [34] = 0   [33:12] address [21:0]   [11:0] data [31:20]
  //   body 1 [34] = 1   [33:14] data [19:0]      [13:0] zero
  typedef struct packed {
    logic [ROUTE_HOP_W-1:0] hop0;
    logic [ROUTE_HOP_W-1:0] hop1;
    logic [DOM_IDX_W-1:0]   domain;
    logic [TAG_W-1:0]       tag;
    logic [GEN_W-1:0]       gen;
    sc_op_e                 op;
    logic [SC_ADDR_W-1:0]   addr;
    logic [SC_DATA_W-1:0]   data;
  } sc_req_t;

  // Reply as carried in two upstream frames
  //   head kind 2   [21:18] tag   [17:16] generation   [15:11] sequence
  //        [10:8] status   [7:0] data [31:24]
  //   body kind 3'b1xx with data [23:22] in kind [1:0]   [21:0] data [21:0]
  typedef struct packed {
    logic [TAG_W-1:0]     tag;
    logic [GEN_W-1:0]     gen;
    logic [SEQ_W-1:0]     seq;
    sc_status_e           status;
    logic [SC_DATA_W-1:0] data;
  } sc_reply_t;

  // Reply as held in the staging memory; the sequence number is checked on
  // arrival and not stored
  typedef struct packed {
    logic [TAG_W-1:0]     tag;
    logic [GEN_W-1:0]     gen;
    sc_status_e           status;
    logic [SC_DATA_W-1:0] data;
  } sc_staged_t;

  localparam int SC_STAGED_W           = $bits(sc_staged_t);

  // In-band register access from slow control
  typedef struct packed {
    logic                  write;
    logic [REG_ADDR_W-1:0] addr;
    logic [31:0]           wdata;
  } reg_req_t;

  typedef struct packed {
    logic        error;
    logic [31:0] rdata;
  } reg_resp_t;

  // ===========================================================================
  // Lane states
  // ===========================================================================

  // Slot of a transmit lane that carries a step of a series. A carry from
  // parity 0 takes effect with the slot's present cycle, a carry from
  // parity 1 one cycle later.
  typedef enum logic [2:0] {
    STEP_NONE       = 3'd0,
    STEP_PLAIN      = 3'd1,
    STEP_UP_EARLY   = 3'd2,
    STEP_UP_LATE    = 3'd3,
    STEP_DOWN_EARLY = 3'd4,
    STEP_DOWN_LATE  = 3'd5
  } step_slot_e;

  typedef enum logic [2:0] {
    LANE_DOWN    = 3'd0,   // receive domain held in reset
    LANE_ALIGN   = 3'd1,   // header search and bitslips
    LANE_PHASE   = 3'd2,   // waiting for an averaged phase
    LANE_CHECK   = 3'd3,   // counting good frames
    LANE_UP      = 3'd4
  } lane_state_e;

  typedef enum logic [1:0] {
    TIME_IDLE    = 2'd0,   // counting alone, not locked to upstream
    TIME_ARMED   = 2'd1,   // waiting for the first valid message
    TIME_LOCKED  = 2'd2,   // messages compared every 8192 frames
    TIME_ERROR   = 2'd3    // mismatch seen
  } time_state_e;

  // ===========================================================================
  // Configuration
  // ===========================================================================

  typedef struct packed {
    logic                         enable;
    logic                         fence;          // software fence
    dmask_t                       dmask;          // domains served by the port
    logic [4:0]                   quota;          // link tags, 1 to 16
    logic signed [15:0]           asym;           // one-way asymmetry, T/4096 units
    logic                         cap_force;      // capture path forced by software
    logic                         cap_force_fall; // forced path: 1 = falling edge
  } port_cfg_t;

  typedef struct packed {
    logic                         bcast_accept;   // accepts all-domain upstream commands
    logic [7:0]                   throttle_on;    // fill threshold for throttle on
    logic [7:0]                   throttle_off;   // fill threshold for release
    logic [7:0]                   clear_level;    // fill threshold for a FIFO clear
    logic [15:0]                  clear_holdoff;  // frames after a FIFO clear
    logic [3:0]                   weight;         // reply and shared tag weight, 1 to 15
    logic [9:0]                   min_cells;      // reserved reply cells
  } dom_cfg_t;

  typedef struct packed {
    logic [7:0]                   lock_good;      // good headers to lock
    logic [7:0]                   loss_bad;       // bad frames to lose lock
    logic [1:0]                   pos_limit;      // positions the hub fills itself
    logic                         time_auto_sync; // load from the first message
    logic                         time_auto_resync;
    logic [15:0]                  fence_thresh;   // error count that fences a port
    logic [PHASE_W-1:0]           ddmtd_offset;   // global phase offset
    logic [RTT_W-1:0]             cal_target;     // equalization target, T/256 units
    logic [CAL_FRAC_W-1:0]        cal_target_frac; // target fraction, T/4096 units
    logic [19:0]                  sc_timeout;     // core cycles per outstanding request
    logic [11:0]                  pool_cells;     // shared reply pool
    logic [EQ_SIZE_W-1:0]         eq_size;        // codes per step of a series
    logic [EQ_SPACING_W-1:0]      eq_spacing;     // frames between steps
  } glb_cfg_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // One CRC-16 step over a vector, MSB first, zero initial value
  function automatic logic [CRC_W-1:0] crc16_update(input logic [CRC_W-1:0] crc_in,
                                                    input logic             bit_in);
    logic feedback;
    feedback = crc_in[CRC_W-1] ^ bit_in;
    return {crc_in[CRC_W-2:0], 1'b0} ^ (feedback ? CRC_POLY : '0);
  endfunction

  // CRC of frame bits [79:40] followed by 24 zero bits
  function automatic logic [CRC_W-1:0] crc16_word0(input logic [WORD_W-1:0] word0);
    logic [CRC_W-1:0] crc;
    crc = '0;
    for (int i = WORD_W - 1; i >= 0; i--) crc = crc16_update(crc, word0[i]);
    for (int i = 0; i < 24; i++) crc = crc16_update(crc, 1'b0);
    return crc;
  endfunction

  // CRC of frame bits [39:16] alone
  function automatic logic [CRC_W-1:0] crc16_word1(input logic [23:0] word1_data);
    logic [CRC_W-1:0] crc;
    crc = '0;
    for (int i = 23; i >= 0; i--) crc = crc16_update(crc, word1_data[i]);
    return crc;
  endfunction

  function automatic logic [FRAME_W-1:0] dn_pack(input dn_frame_t f);
    logic [PAYLOAD_W-1:0] payload;
    logic [FRAME_W-1:0]   frame;
    payload = {f.fc, f.credit, f.kind, f.payload} ^ WHITEN_PATTERN;
    frame   = {FRAME_HEADER, payload, 16'h0000};
    frame[CRC_W-1:0] = crc16_word0(frame[79:40]) ^ crc16_word1(frame[39:16]);
    return frame;
  endfunction

  function automatic logic [FRAME_W-1:0] up_pack(input up_frame_t f);
    logic [PAYLOAD_W-1:0] payload;
    logic [FRAME_W-1:0]   frame;
    payload = {f.throttled, f.fill, f.fill_dom, f.kind, f.payload[21:8],
               f.almost_full, f.error, f.payload[7:0]} ^ WHITEN_PATTERN;
    frame   = {FRAME_HEADER, payload, 16'h0000};
    frame[CRC_W-1:0] = crc16_word0(frame[79:40]) ^ crc16_word1(frame[39:16]);
    return frame;
  endfunction

  function automatic logic frame_crc_ok(input logic [FRAME_W-1:0] frame);
    return (crc16_word0(frame[79:40]) ^ crc16_word1(frame[39:16])) == frame[15:0];
  endfunction

  function automatic dn_frame_t dn_unpack(input logic [FRAME_W-1:0] frame);
    logic [PAYLOAD_W-1:0] payload;
    dn_frame_t            f;
    payload   = frame[75:16] ^ WHITEN_PATTERN;
    f.fc      = payload[59:44];
    f.credit  = payload[43:38];
    f.kind    = dn_kind_e'(payload[37:35]);
    f.payload = payload[34:0];
    return f;
  endfunction

  function automatic up_frame_t up_unpack(input logic [FRAME_W-1:0] frame);
    logic [PAYLOAD_W-1:0] payload;
    up_frame_t            f;
    payload         = frame[75:16] ^ WHITEN_PATTERN;
    f.throttled     = payload[59:52];
    f.fill          = payload[51:44];
    f.fill_dom      = payload[43:41];
    f.kind          = up_kind_e'(payload[40:38]);
    f.payload       = {payload[37:24], payload[7:0]};
    f.almost_full   = payload[23:16];
    f.error         = payload[15:8];
    return f;
  endfunction

  // ===========================================================================
  // Lowest set bit
  // ===========================================================================

  localparam int LOWEST_SET_W = 6;
  localparam int LOWEST_SET_SLOTS = 1 << LOWEST_SET_W;

  // Log-depth tree, because a loop that keeps the first hit synthesizes to a
  // ripple chain as long as the vector. Narrower vectors are zero-extended,
  // and with no bit set the result is all ones.
  function automatic logic [LOWEST_SET_W-1:0] lowest_set(input logic [LOWEST_SET_SLOTS-1:0] bits);
    logic [LOWEST_SET_SLOTS-1:0] valid;
    logic [    LOWEST_SET_W-1:0] index [LOWEST_SET_SLOTS];
    valid = bits;
    for (int i = 0; i < LOWEST_SET_SLOTS; i++) index[i] = '0;
    for (int level = 0; level < LOWEST_SET_W; level++) begin
      for (int node = 0; node < (LOWEST_SET_SLOTS >> (level + 1)); node++) begin
        logic                    left_valid;
        logic                    right_valid;
        logic [LOWEST_SET_W-1:0] left_index;
        logic [LOWEST_SET_W-1:0] right_index;
        left_valid  = valid[2*node];
        right_valid = valid[2*node+1];
        left_index  = index[2*node];
        right_index = index[2*node+1];
        valid[node] = left_valid || right_valid;
        index[node] = left_valid ? left_index : (right_index | LOWEST_SET_W'(1 << level));
      end
    end
    return index[0];
  endfunction

endpackage
