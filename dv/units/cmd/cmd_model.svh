// Reference command parser, written from the command processor specification

class cmd_model;

  // Parser state
  bit in_pass;
  bit pass_open;
  bit halted;
  fe_state_t fe;
  fe_area_t area;

  // Expected outputs, in order
  pa_cmd_t pa[$];
  pass_state_t pass[$];
  be_state_t state[$];
  cfg_error_e cfg_errors[$];
  cmd_error_t cmd_errors[$];
  int passes_started;

  // Offset of the next packet and the packet boundaries seen
  bit [31:0] next_packet;
  bit [31:0] boundaries[$];

  function void reset();
    in_pass = 0;
    pass_open = 0;
    halted = 0;
    fe = '0;
    area = '0;
    pa.delete();
    pass.delete();
    state.delete();
    cfg_errors.delete();
    cmd_errors.delete();
    passes_started = 0;
    next_packet = 0;
    boundaries.delete();
    boundaries.push_back(0);
  endfunction

  static function int ceil_div(int a, int b);
    return (a + b - 1) / b;
  endfunction

  static function bit line_aligned(bit [63:0] value);
    return value[5:0] == 0;
  endfunction

  // Pass validation, rules in table order
  static function cfg_error_e check_pass(pass_state_t p);
    int bx;
    int by;
    int bytes;
    int limit;
    int targets;
    bit format_bad;
    longint need;
    if (p.width == 0 || p.width > 4096 || p.height == 0 || p.height > 4096) return CFG_ERR_AREA;
    bx = ceil_div(p.width, 32);
    by = ceil_div(p.height, 32);
    if (ceil_div(bx, 2) * ceil_div(by, 2) > 2048) return CFG_ERR_BIN_BANKS;
    format_bad = 0;
    targets = 0;
    bytes = 0;
    for (int t = 0; t < 4; t++) begin
      if (t > 0 && p.target[t].enable && !p.target[t-1].enable) format_bad = 1;
      if (!p.target[t].enable) continue;
      targets++;
      bytes += (p.target[t].format == FMT_RGBA16F) ? 8 : 4;
      if (p.target[t].format == 2'd3 || p.target[t].load_op == 2'd3) format_bad = 1;
      if (!line_aligned(p.target[t].base) || !line_aligned(p.target[t].pitch)) format_bad = 1;
      if (p.msaa4 && !line_aligned(p.target[t].ms_base)) format_bad = 1;
    end
    if (p.depth.enable) begin
      if (p.depth.load_op == 2'd3 || p.depth.store_op > 1) format_bad = 1;
      if (!line_aligned(p.depth.base) || !line_aligned(p.depth.pitch)) format_bad = 1;
      if (p.msaa4 && !line_aligned(p.depth.ms_base)) format_bad = 1;
    end
    if (targets == 0 || p.tile_size == 2'd3 || p.tile_order == 2'd3) format_bad = 1;
    if (format_bad) return CFG_ERR_FORMAT;
    limit = (p.tile_size == TILE_32X16) ? 128 : (p.tile_size == TILE_16X16) ? 256 : 64;
    if ((p.msaa4 ? 4 : 1) * bytes > limit) return CFG_ERR_TILE_BYTES;
    need = longint'(ceil_div(bx * by, 8)) * 64 + 192 + 64 * longint'(bx * by);
    if (!line_aligned(p.ring_base) || !line_aligned(p.ring_size) || longint'(p.ring_size) < need)
      return CFG_ERR_RING;
    return CFG_ERR_NONE;
  endfunction

  static function int expected_length(bit [7:0] opcode);
    case (opcode)
      OP_PASS_BEGIN: return PASS_DWORDS;
      OP_DRAW_STATE: return DRAW_STATE_DWORDS;
      OP_DRAW: return DRAW_DWORDS;
      OP_PASS_END: return 0;
      default: return -1;
    endcase
  endfunction

  // One packet: its dwords, their ring offsets and whether each came from a failed read
  function void packet(bit [31:0] dwords[$], bit [31:0] offsets[$], bit bad[$], bit [31:0] after);
    cmd_header_t header;
    bit [PASS_DWORDS*32-1:0] payload;
    cmd_error_t error;
    pa_cmd_t token;
    pass_state_t p;
    draw_state_t ds;
    cfg_error_e code;
    if (halted) return;
    header = dwords[0];
    error = '0;
    error.offset = offsets[0];
    if (bad[0]) error.code = CMD_ERR_READ;
    else if (!(header.opcode inside {OP_NOP, OP_PASS_BEGIN, OP_DRAW_STATE, OP_DRAW, OP_PASS_END}))
      error.code = CMD_ERR_OPCODE;
    else if (header.opcode != OP_NOP && header.length != expected_length(header.opcode))
      error.code = CMD_ERR_LENGTH;
    else if ((header.opcode == OP_PASS_BEGIN && in_pass)
             || (header.opcode inside {OP_DRAW_STATE, OP_DRAW, OP_PASS_END} && !in_pass))
      error.code = CMD_ERR_SEQUENCE;
    else begin
      for (int k = 1; k < dwords.size(); k++) begin
        if (bad[k]) begin
          error.code   = CMD_ERR_READ;
          error.offset = offsets[k];
          break;
        end
      end
    end
    if (error.code != CMD_ERR_NONE) begin
      cmd_errors.push_back(error);
      halted = 1;
      // The error ends an open pass as its PASS_END would
      if (pass_open) begin
        token = '0;
        token.kind = FE_PASS_END;
        token.fe = fe;
        token.area = area;
        pa.push_back(token);
      end
      in_pass = 0;
      pass_open = 0;
      return;
    end

    next_packet = after;
    boundaries.push_back(after);
    payload = '0;
    for (int k = 1; k < dwords.size() && k <= PASS_DWORDS; k++) payload[32*(k-1)+:32] = dwords[k];

    token = '0;
    token.fe = fe;
    token.area = area;
    case (header.opcode)
      OP_PASS_BEGIN: begin
        in_pass = 1;
        p = pass_state_t'(payload[$bits(pass_state_t)-1:0]);
        code = check_pass(p);
        if (code == CFG_ERR_NONE) begin
          pass_open = 1;
          area.width = p.width;
          area.height = p.height;
          area.tile_size = p.tile_size;
          area.msaa4 = p.msaa4;
          token.kind = FE_PASS_BEGIN;
          token.area = area;
          pa.push_back(token);
          pass.push_back(p);
          passes_started++;
        end else begin
          pass_open = 0;
          cfg_errors.push_back(code);
        end
      end
      OP_DRAW_STATE: begin
        ds = draw_state_t'(payload[$bits(draw_state_t)-1:0]);
        if (pass_open) begin
          fe = ds.fe;
          token.kind = FE_STATE;
          token.fe   = fe;
          pa.push_back(token);
          state.push_back(ds.be);
        end
      end
      OP_DRAW: begin
        token.kind = FE_TRI;
        token.draw = draw_cmd_t'(payload[$bits(draw_cmd_t)-1:0]);
        token.drop = !pass_open;
        pa.push_back(token);
      end
      OP_PASS_END: begin
        in_pass = 0;
        if (pass_open) begin
          token.kind = FE_PASS_END;
          pa.push_back(token);
        end
        pass_open = 0;
      end
      default: ;
    endcase
  endfunction

endclass
