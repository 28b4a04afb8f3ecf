// =============================================================================
// nsk_pkg_tb.sv : frame packing and CRC against an independent model
// =============================================================================

module nsk_pkg_tb;
  import nsk_pkg::*;

  int errors = 0;

  // ===========================================================================
  // Reference CRC by polynomial long division
  // ===========================================================================

  function automatic logic [15:0] ref_crc(input logic [63:0] msg);
    logic [79:0] rem;
    rem = {msg, 16'h0000};
    for (int i = 79; i >= 16; i--) begin
      if (rem[i]) rem[i-:17] = rem[i-:17] ^ {1'b1, 16'h1021};
    end
    return rem[15:0];
  endfunction

  function automatic logic [15:0] pkg_crc_bytes(input logic [71:0] bytes);
    logic [15:0] crc;
    crc = '0;
    for (int i = 71; i >= 0; i--) crc = crc16_update(crc, bytes[i]);
    return crc;
  endfunction

  // ===========================================================================
  // Field positions of the frame tables
  // ===========================================================================

  function automatic logic [79:0] unwhiten(input logic [79:0] frame);
    logic [79:0] plain;
    plain = frame;
    plain[75:16] = frame[75:16] ^ WHITEN_PATTERN;
    return plain;
  endfunction

  function automatic int dn_fields_wrong(input dn_frame_t f, input logic [79:0] frame);
    logic [79:0] plain;
    plain = unwhiten(frame);
    return int'(plain[75:68] !== f.fc.code) + int'(plain[67:60] !== f.fc.mask) +
        int'(plain[59:54] !== f.credit) + int'(plain[53:51] !== f.kind) +
        int'(plain[50:16] !== f.payload);
  endfunction

  function automatic int up_fields_wrong(input up_frame_t f, input logic [79:0] frame);
    logic [79:0] plain;
    plain = unwhiten(frame);
    return int'(plain[75:68] !== f.throttled) + int'(plain[67:60] !== f.fill) +
        int'(plain[59:57] !== f.fill_dom) + int'(plain[56:54] !== f.kind) +
        int'(plain[53:40] !== f.payload[21:8]) + int'(plain[39:32] !== f.almost_full) +
        int'(plain[31:24] !== f.error) + int'(plain[23:16] !== f.payload[7:0]);
  endfunction

  // Constants that other units take their positions from
  task automatic check_constants();
    int wrong;
    wrong = int'(CREDIT_W != 6) + int'(DN_PAYLOAD_W != 35) + int'(DN_CREDIT_MSB != 59) +
        int'(DN_KIND_MSB != 53) + int'(DN_PAYLOAD_MSB != 50) + int'(CMDS_POS1_MSB != 34) +
        int'(CMDS_POS2_MSB != 18) + int'(TIME_MSG_LSB != 13) +
        int'(FRAME_COUNT_W - TIME_MSG_LSB != DN_PAYLOAD_W) + int'(SEQ_W != 5) +
        int'(STATUS_W != 3) + int'($bits(sc_reply_t) != 46) +
        int'(UP_KIND_CREDIT_ACK != 3'd3) + int'(UP_KIND_REPLY_HEAD != 3'd2);
    for (int k = 0; k < 8; k++) begin
      up_kind_e kind = up_kind_e'(k);
      bit       body = kind inside {UP_KIND_REPLY_BODY0, UP_KIND_REPLY_BODY1,
                                    UP_KIND_REPLY_BODY2, UP_KIND_REPLY_BODY3};
      if (kind[UP_KIND_BODY_BIT] !== body) wrong++;
    end
    if (wrong != 0) begin
      $display("ERROR: %0d frame constants differ from the frame tables", wrong);
      errors += wrong;
    end
  endtask

  initial begin
    dn_frame_t   dn_in;
    dn_frame_t   dn_out;
    up_frame_t   up_in;
    up_frame_t   up_out;
    logic [79:0] frame;
    logic [79:0] bad;

    check_constants();

    // Check vector of CRC-16/XMODEM: "123456789" gives 0x31C3
    if (pkg_crc_bytes(72'h31_32_33_34_35_36_37_38_39) !== 16'h31C3) begin
      $display("ERROR: CRC check vector");
      errors++;
    end

    for (int n = 0; n < 2000; n++) begin
      dn_in = dn_frame_t'({$urandom, $urandom});
      frame = dn_pack(dn_in);
      dn_out = dn_unpack(frame);
      if (frame[79:76] !== FRAME_HEADER) errors++;
      if (frame[15:0] !== ref_crc(frame[79:16])) begin
        $display("ERROR: downstream CRC %h", frame);
        errors++;
      end
      if (dn_out !== dn_in || !frame_crc_ok(frame)) begin
        $display("ERROR: downstream round trip %h", frame);
        errors++;
      end
      if (dn_fields_wrong(dn_in, frame) != 0) begin
        $display("ERROR: downstream field positions %h", frame);
        errors++;
      end
      bad = frame ^ (80'd1 << ($urandom % 80));
      if (frame_crc_ok(bad) && bad[79:76] == FRAME_HEADER) begin
        $display("ERROR: single-bit error not seen %h", bad);
        errors++;
      end

      up_in = up_frame_t'({$urandom, $urandom});
      frame = up_pack(up_in);
      up_out = up_unpack(frame);
      if (frame[15:0] !== ref_crc(frame[79:16])) begin
        $display("ERROR: upstream CRC %h", frame);
        errors++;
      end
      if (up_out !== up_in) begin
        $display("ERROR: upstream round trip %h", frame);
        errors++;
      end
      if (up_fields_wrong(up_in, frame) != 0) begin
        $display("ERROR: upstream field positions %h", frame);
        errors++;
      end

      // Almost-full and error sit in word 1
      if ((frame[39:32] ^ WHITEN_PATTERN[23:16]) !== up_in.almost_full) errors++;
      if ((frame[31:24] ^ WHITEN_PATTERN[15:8]) !== up_in.error) errors++;
    end

    // Idle frames keep transitions on the line
    frame = dn_pack('0);
    if (frame[79:40] == '0 || frame[39:0] == '0) errors++;

    if (errors == 0) $display("PASS nsk_pkg_tb");
    else $display("FAIL nsk_pkg_tb: %0d errors", errors);
    $finish;
  end

endmodule
