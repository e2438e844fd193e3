package tb_regs_cap_pkg;

  localparam longint D = 16;
  localparam longint FB = 3200;
  localparam longint GF = 9600;
  localparam longint RB = 64;
  localparam longint GR = 10;
  localparam longint QB = 320;
  localparam longint QG = 52;
  localparam longint HB = 20;
  localparam longint PS = 64;

  function automatic longint floor_div(longint value, longint divisor);
    longint quotient = value / divisor;
    if (value % divisor != 0 && value < 0) quotient--;
    return quotient;
  endfunction

  // push floor of a job, max(BX, BG) before any macroblock is coded
  function automatic longint cap_floor(longint frame_mbs, longint slice_mbs);
    longint lag = (frame_mbs < D) ? frame_mbs : D;
    longint rest = frame_mbs - lag;
    longint slices = (frame_mbs + slice_mbs - 1) / slice_mbs;
    longint lb = lag * FB + rest * RB + QB;
    longint lg = lag * GF + rest * GR + QG;
    longint bx = PS + floor_div(3 * lb + 15, 16) + 2 * (slices + 1) + HB * slices;
    longint bg = PS + 4 * slices + 4 + floor_div(3 * lg - 288 * frame_mbs, 32);
    return (bx > bg) ? bx : bg;
  endfunction

endpackage
