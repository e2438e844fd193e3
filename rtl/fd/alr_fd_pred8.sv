module alr_fd_pred8
  import alr_pkg::*;
  import alr_loop_pkg::*;
  import alr_fd_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_flush,
    input  logic                     i_valid,
    input  logic     [I8_MODE_W-1:0] i_mode,
    input  ref8_t                    i_ref,
    output logic                     o_valid,
    output blk_pix_t                 o_pred,
    output blk_pix_t                 o_now
);

  typedef enum logic [1:0] {
    FROM_LINE,
    FROM_TAP3,
    FROM_TAP2,
    FROM_DC
  } source_e;

  typedef struct packed {
    source_e    source;
    logic [4:0] index;
  } pick_t;

  logic     valid_r;
  blk_pix_t pred;

  // which filtered value each mode uses at (x, y), clauses 8.3.2.2.2 to 8.3.2.2.10
  function automatic pick_t pick(input int mode, input int x, input int y);
    pick_t result;
    int    zone;
    result = '{source: FROM_DC, index: 5'd0};
    case (mode)
      0: result = '{source: FROM_LINE, index: 5'(9 + x)};
      1: result = '{source: FROM_LINE, index: 5'(7 - y)};
      3: result = '{source: FROM_TAP3, index: 5'(10 + x + y)};
      4: result = '{source: FROM_TAP3, index: 5'(8 + x - y)};
      5: begin
        zone = 2 * x - y;
        if (zone >= 0 && zone % 2 == 0) result = '{source: FROM_TAP2, index: 5'(8 + x - y / 2)};
        else if (zone > 0) result = '{source: FROM_TAP3, index: 5'(8 + x - y / 2)};
        else if (zone == -1) result = '{source: FROM_TAP3, index: 5'(8)};
        else result = '{source: FROM_TAP3, index: 5'(9 - y + 2 * x)};
      end
      6: begin
        zone = 2 * y - x;
        if (zone >= 0 && zone % 2 == 0) result = '{source: FROM_TAP2, index: 5'(7 - y + x / 2)};
        else if (zone > 0) result = '{source: FROM_TAP3, index: 5'(8 - y + x / 2)};
        else if (zone == -1) result = '{source: FROM_TAP3, index: 5'(8)};
        else result = '{source: FROM_TAP3, index: 5'(7 + x - 2 * y)};
      end
      7: begin
        if (y % 2 == 0) result = '{source: FROM_TAP2, index: 5'(9 + x + y / 2)};
        else result = '{source: FROM_TAP3, index: 5'(10 + x + y / 2)};
      end
      8: begin
        zone = x + 2 * y;
        if (zone > 13) result = '{source: FROM_LINE, index: 5'(0)};
        else if (zone % 2 == 0) result = '{source: FROM_TAP2, index: 5'(6 - y - x / 2)};
        else result = '{source: FROM_TAP3, index: 5'(6 - y - x / 2)};
      end
      default: result = '{source: FROM_DC, index: 5'd0};
    endcase
    return result;
  endfunction

  function automatic logic [PIX_W-1:0] fetch(input pick_t choice, input ref8_t refs);
    case (choice.source)
      FROM_LINE: return refs.line[choice.index];
      FROM_TAP3: return refs.tap3[choice.index];
      FROM_TAP2: return refs.tap2[choice.index];
      default:   return refs.dc;
    endcase
  endfunction

  for (genvar y = 0; y < 8; y++) begin : g_row
    for (genvar x = 0; x < 8; x++) begin : g_col
      always_comb begin
        pred[y][x] = i_ref.dc;
        case (i_mode)
          I8_VERTICAL:        pred[y][x] = fetch(pick(0, x, y), i_ref);
          I8_HORIZONTAL:      pred[y][x] = fetch(pick(1, x, y), i_ref);
          I8_DIAG_DOWN_LEFT:  pred[y][x] = fetch(pick(3, x, y), i_ref);
          I8_DIAG_DOWN_RIGHT: pred[y][x] = fetch(pick(4, x, y), i_ref);
          I8_VERTICAL_RIGHT:  pred[y][x] = fetch(pick(5, x, y), i_ref);
          I8_HORIZONTAL_DOWN: pred[y][x] = fetch(pick(6, x, y), i_ref);
          I8_VERTICAL_LEFT:   pred[y][x] = fetch(pick(7, x, y), i_ref);
          I8_HORIZONTAL_UP:   pred[y][x] = fetch(pick(8, x, y), i_ref);
          default:            pred[y][x] = i_ref.dc;
        endcase
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      o_pred <= pred;
    end
  end

  assign o_valid = valid_r;
  assign o_now   = pred;

`ifndef SYNTHESIS
  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(valid_r))
  else $error("8x8 prediction valid unknown");
`endif

endmodule
