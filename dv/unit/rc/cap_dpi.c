/* Byte cap bound of the encoding rules, written from their text for the rate-control test. */
enum { LAG = 16, FB = 3200, GF = 9600, RB = 64, GR = 10, QB = 320, QG = 52, HB = 20, PS = 64 };

static long long floor_div(long long value, long long divisor) {
  long long quotient = value / divisor;

  if (value % divisor != 0 && value < 0) quotient--;
  return quotient;
}

static long long larger(long long a, long long b) { return a > b ? a : b; }

/* slices whose first macroblock comes after macroblock j */
static long long slices_after(long long frame_mbs, long long slice_mbs, long long j) {
  long long count = 0;

  for (long long first = 0; first < frame_mbs; first += slice_mbs) {
    if (first > j) count++;
  }
  return count;
}

static long long bound(long long frame_mbs, long long lag, long long rest, long long slices,
                       long long bytes, long long tail, long long excess) {
  long long lb = lag * FB + rest * RB + QB;
  long long lg = lag * GF + rest * GR + QG;
  long long bx = bytes + floor_div(3 * (tail + lb) + 15, 16) + 2 * (slices + 1) + HB * slices;
  long long bg = bytes + 4 * slices + 4 + floor_div(excess + 3 * lg - 288 * frame_mbs, 32);

  return larger(bx, bg);
}

#ifdef __cplusplus
extern "C" {
#endif

/* max(BX, BG) for macroblock n from the count of j = n - D */
long long cap_dpi_bound(int frame_mbs, int slice_mbs, int n, long long bytes, long long tail,
                        long long excess) {
  return bound(frame_mbs, LAG, frame_mbs - 1 - n, slices_after(frame_mbs, slice_mbs, n - LAG),
               bytes, tail, excess);
}

/* the push floor of a job */
long long cap_dpi_floor(int frame_mbs, int slice_mbs) {
  long long lag = frame_mbs < LAG ? frame_mbs : LAG;

  return bound(frame_mbs, lag, frame_mbs - lag, slices_after(frame_mbs, slice_mbs, -1), PS, 0, 0);
}

#ifdef __cplusplus
}
#endif
