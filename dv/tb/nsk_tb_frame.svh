// =============================================================================
// nsk_tb_frame.svh : testbench frame codec, whitening and CRC
// =============================================================================

// =============================================================================
// Frame constants
// =============================================================================

localparam logic [3:0]  TB_HEADER  = 4'b0101;
localparam logic [59:0] TB_WHITEN  = 60'hB4E_1D2C_96A5_3F0D;
localparam logic [15:0] TB_POLY    = 16'h1021;

localparam int DN_IDLE             = 0;
localparam int DN_TIME             = 1;
localparam int DN_CMDS             = 2;
localparam int DN_ECHO_REQ         = 3;
localparam int DN_SC_HEAD          = 4;
localparam int DN_SC_BODY          = 5;
localparam int DN_CREDIT_RESET     = 6;

localparam int UP_IDLE             = 0;
localparam int UP_ECHO_REPLY       = 1;
localparam int UP_REPLY_HEAD       = 2;
localparam int UP_CREDIT_ACK       = 3;
localparam int UP_REPLY_BODY       = 4;

localparam logic [7:0] CMD_NONE         = 8'h00;
localparam logic [7:0] CMD_THROTTLE_ON  = 8'h01;
localparam logic [7:0] CMD_THROTTLE_OFF = 8'h02;
localparam logic [7:0] CMD_FIFO_CLEAR   = 8'h03;
localparam logic [7:0] CMD_TIME_SYNC    = 8'h04;
localparam logic [7:0] CMD_GENERIC      = 8'h10;

// =============================================================================
// Decoded frames
// =============================================================================

typedef struct packed {
  logic [7:0] code;
  logic [7:0] mask;
} tb_cmd_t;

typedef struct packed {
  tb_cmd_t first;
  tb_cmd_t second;
} tb_cmd_pair_t;

typedef struct packed {
  tb_cmd_t     fc;
  logic [5:0]  credit;
  logic [2:0]  kind;
  logic [34:0] payload;
} tb_dn_t;

typedef struct packed {
  logic [7:0]  throttled;
  logic [7:0]  fill;
  logic [2:0]  fill_dom;
  logic [2:0]  kind;
  logic [21:0] payload;
  logic [7:0]  almost_full;
  logic [7:0]  error;
} tb_up_t;

// =============================================================================
// CRC-16, byte-wise with a table
// =============================================================================

logic [15:0] crc_table[256];
bit          crc_table_built = 0;

function automatic void build_crc_table();
  for (int byte_value = 0; byte_value < 256; byte_value++) begin
    logic [15:0] remainder;
    remainder = 16'(byte_value) << 8;
    for (int step = 0; step < 8; step++) begin
      remainder = remainder[15] ? ((remainder << 1) ^ TB_POLY) : (remainder << 1);
    end
    crc_table[byte_value] = remainder;
  end
  crc_table_built = 1;
endfunction

// CRC of frame bits [79:16], most significant byte first
function automatic logic [15:0] frame_crc(input logic [79:0] frame);
  logic [15:0] crc;
  logic [7:0]  data_byte;
  if (!crc_table_built) build_crc_table();
  crc = '0;
  for (int index = 0; index < 8; index++) begin
    data_byte = frame[79-8*index-:8];
    crc = (crc << 8) ^ crc_table[crc[15:8] ^ data_byte];
  end
  return crc;
endfunction

function automatic bit frame_ok(input logic [79:0] frame);
  return frame[79:76] == TB_HEADER && frame_crc(frame) == frame[15:0];
endfunction

function automatic logic [79:0] seal(input logic [59:0] clear_payload);
  logic [79:0] frame;
  frame        = '0;
  frame[79:76] = TB_HEADER;
  frame[75:16] = clear_payload ^ TB_WHITEN;
  frame[15:0]  = frame_crc(frame);
  return frame;
endfunction

// =============================================================================
// Downstream format
// =============================================================================

function automatic logic [79:0] dn_encode(input tb_dn_t fields);
  logic [59:0] clear;
  clear[59:52] = fields.fc.code;
  clear[51:44] = fields.fc.mask;
  clear[43:38] = fields.credit;
  clear[37:35] = fields.kind;
  clear[34:0]  = fields.payload;
  return seal(clear);
endfunction

function automatic tb_dn_t dn_decode(input logic [79:0] frame);
  logic [59:0] clear;
  tb_dn_t      fields;
  clear          = frame[75:16] ^ TB_WHITEN;
  fields.fc.code = clear[59:52];
  fields.fc.mask = clear[51:44];
  fields.credit  = clear[43:38];
  fields.kind    = clear[37:35];
  fields.payload = clear[34:0];
  return fields;
endfunction

function automatic tb_dn_t dn_idle();
  tb_dn_t fields;
  fields = '0;
  return fields;
endfunction

// Commands in positions 1 and 2 of a CMDS shared slot
function automatic logic [34:0] cmds_payload(input tb_cmd_t pos1, input tb_cmd_t pos2);
  return {pos1, pos2, 3'b0};
endfunction

function automatic tb_cmd_t dn_command(input tb_dn_t fields, input int position);
  if (position == 0) return fields.fc;
  if (fields.kind != 3'(DN_CMDS)) return '0;
  return position == 1 ? fields.payload[34:19] : fields.payload[18:3];
endfunction

// Time message: frame count bits [47:13], sent when bits [12:0] are zero
localparam int TIME_LOW_BITS = 13;

function automatic bit time_frame(longint count);
  return count[TIME_LOW_BITS-1:0] == '0;
endfunction

function automatic logic [34:0] time_payload(longint count);
  return 35'(count >> TIME_LOW_BITS);
endfunction

function automatic longint time_count(logic [34:0] payload);
  return longint'(payload) << TIME_LOW_BITS;
endfunction

// =============================================================================
// Upstream format
// =============================================================================

function automatic logic [79:0] up_encode(input tb_up_t fields);
  logic [59:0] clear;
  clear[59:52] = fields.throttled;
  clear[51:44] = fields.fill;
  clear[43:41] = fields.fill_dom;
  clear[40:38] = fields.kind;
  clear[37:24] = fields.payload[21:8];
  clear[23:16] = fields.almost_full;
  clear[15:8]  = fields.error;
  clear[7:0]   = fields.payload[7:0];
  return seal(clear);
endfunction

function automatic tb_up_t up_decode(input logic [79:0] frame);
  logic [59:0] clear;
  tb_up_t      fields;
  clear              = frame[75:16] ^ TB_WHITEN;
  fields.throttled   = clear[59:52];
  fields.fill        = clear[51:44];
  fields.fill_dom    = clear[43:41];
  fields.kind        = clear[40:38];
  fields.payload     = {clear[37:24], clear[7:0]};
  fields.almost_full = clear[23:16];
  fields.error       = clear[15:8];
  return fields;
endfunction

function automatic string cmd_text(input tb_cmd_t command);
  return $sformatf("%02h/%02h", command.code, command.mask);
endfunction

// =============================================================================
// Slow-control payloads
// =============================================================================

typedef struct {
  logic [5:0]  hop0;
  logic [5:0]  hop1;
  logic [2:0]  domain;
  logic [3:0]  tag;
  logic [1:0]  gen;
  logic [3:0]  op;
  logic [31:0] addr;
  logic [31:0] data;
} tb_sc_req_t;

typedef struct {
  logic [3:0]  tag;
  logic [1:0]  gen;
  logic [4:0]  seq;
  logic [3:0]  status;
  logic [31:0] data;
  bit          ack;
} tb_sc_reply_t;

// Request frames: SC_HEAD, then SC_BODY with index 0 and 1
function automatic logic [34:0] sc_head_payload(tb_sc_req_t request);
  return {request.hop0, request.hop1, request.domain, request.tag, request.gen, request.op,
          request.addr[31:22]};
endfunction

function automatic logic [34:0] sc_body0_payload(tb_sc_req_t request);
  return {1'b0, request.addr[21:0], request.data[31:20]};
endfunction

function automatic logic [34:0] sc_body1_payload(tb_sc_req_t request);
  return {1'b1, request.data[19:0], 14'd0};
endfunction

function automatic void sc_head_fields(logic [34:0] payload, ref tb_sc_req_t request);
  request             = '{default: '0};
  request.hop0        = payload[34:29];
  request.hop1        = payload[28:23];
  request.domain      = payload[22:20];
  request.tag         = payload[19:16];
  request.gen         = payload[15:14];
  request.op          = payload[13:10];
  request.addr[31:22] = payload[9:0];
endfunction

function automatic void sc_body0_fields(logic [34:0] payload, ref tb_sc_req_t request);
  request.addr[21:0]  = payload[33:12];
  request.data[31:20] = payload[11:0];
endfunction

function automatic void sc_body1_fields(logic [34:0] payload, ref tb_sc_req_t request);
  request.data[19:0] = payload[33:14];
endfunction

function automatic bit sc_body_index(logic [34:0] payload);
  return payload[34];
endfunction

// Reply frames: REPLY_HEAD, then REPLY_BODY in the next frame. The body takes
// kinds 4 to 7 and carries data [23:22] in the low kind bits.
function automatic bit is_reply_body(logic [2:0] kind);
  return kind[2];
endfunction

function automatic logic [21:0] reply_head_payload(tb_sc_reply_t reply);
  return {reply.tag, reply.gen, reply.seq, reply.status[2:0], reply.data[31:24]};
endfunction

function automatic logic [2:0] reply_body_kind(tb_sc_reply_t reply);
  return {1'b1, reply.data[23:22]};
endfunction

function automatic void reply_head_fields(logic [21:0] payload, ref tb_sc_reply_t reply);
  reply        = '{default: '0};
  reply.tag    = payload[21:18];
  reply.gen    = payload[17:16];
  reply.seq    = payload[15:11];
  reply.status = {1'b0, payload[10:8]};
  reply.data   = {payload[7:0], 24'd0};
endfunction

function automatic void reply_body_fields(logic [2:0] kind, logic [21:0] payload, ref tb_sc_reply_t reply);
  reply.data[23:0] = {kind[1:0], payload};
endfunction

// =============================================================================
// Reply credits
// =============================================================================

// A sender may start a reply while the grant count is 1 to 32 ahead of its
// count of replies sent, both modulo 64
localparam int CREDIT_MODULUS = 64;
localparam int CREDIT_WINDOW  = 32;
localparam int SEQ_MODULUS    = 32;

function automatic int credits_held(logic [5:0] grant, logic [5:0] sent);
  int difference;
  difference = int'(6'(grant - sent));
  return difference <= CREDIT_WINDOW ? difference : 0;
endfunction
