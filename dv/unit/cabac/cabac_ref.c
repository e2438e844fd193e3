/* usage: cabac_ref SEED TRACE_FILE EXPECT_FILE [SLICES [BYPASS_PERCENT [HOLD]]] */
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define CONTEXTS 460
#define MAX_BYTES (1 << 22)
#define MAX_ENTRIES (1 << 20)
#define MAX_BYPASS 40
#define MB_LIMIT_BITS 3200
#define MB_LIMIT_SAFE 1600
#define MB_FINAL_LIMIT 16000
#define MB_RUN_SAFE 12800
#define PCM_BYTES 384

static const int8_t init_i[CONTEXTS][2] = {
    {20, -15}, {2, 54}, {3, 74}, {20, -15}, {2, 54}, {3, 74}, {-28, 127}, {-23, 104},
    {-6, 53}, {-1, 54}, {7, 51},
    /* 11..59 are not used by I slices */
    {0, 0}, {0, 0}, {0, 0}, {0, 0}, {0, 0}, {0, 0}, {0, 0}, {0, 0}, {0, 0}, {0, 0},
    {0, 0}, {0, 0}, {0, 0}, {0, 0}, {0, 0}, {0, 0}, {0, 0}, {0, 0}, {0, 0}, {0, 0},
    {0, 0}, {0, 0}, {0, 0}, {0, 0}, {0, 0}, {0, 0}, {0, 0}, {0, 0}, {0, 0}, {0, 0},
    {0, 0}, {0, 0}, {0, 0}, {0, 0}, {0, 0}, {0, 0}, {0, 0}, {0, 0}, {0, 0}, {0, 0},
    {0, 0}, {0, 0}, {0, 0}, {0, 0}, {0, 0}, {0, 0}, {0, 0}, {0, 0}, {0, 0},
    /* 60..69 */
    {0, 41}, {0, 63}, {0, 63}, {0, 63}, {-9, 83}, {4, 86}, {0, 97}, {-7, 72},
    {13, 41}, {3, 62},
    /* 70..87 */
    {0, 11}, {1, 55}, {0, 69}, {-17, 127}, {-13, 102}, {0, 82}, {-7, 74}, {-21, 107},
    {-27, 127}, {-31, 127}, {-24, 127}, {-18, 95}, {-27, 127}, {-21, 114}, {-30, 127}, {-17, 123},
    {-12, 115}, {-16, 122},
    /* 88..104 */
    {-11, 115}, {-12, 63}, {-2, 68}, {-15, 84}, {-13, 104}, {-3, 70}, {-8, 93}, {-10, 90},
    {-30, 127}, {-1, 74}, {-6, 97}, {-7, 91}, {-20, 127}, {-4, 56}, {-5, 82}, {-7, 76},
    {-22, 125},
    /* 105..135 */
    {-7, 93}, {-11, 87}, {-3, 77}, {-5, 71}, {-4, 63}, {-4, 68}, {-12, 84}, {-7, 62},
    {-7, 65}, {8, 61}, {5, 56}, {-2, 66}, {1, 64}, {0, 61}, {-2, 78}, {1, 50},
    {7, 52}, {10, 35}, {0, 44}, {11, 38}, {1, 45}, {0, 46}, {5, 44}, {31, 17},
    {1, 51}, {7, 50}, {28, 19}, {16, 33}, {14, 62}, {-13, 108}, {-15, 100},
    /* 136..165 */
    {-13, 101}, {-13, 91}, {-12, 94}, {-10, 88}, {-16, 84}, {-10, 86}, {-7, 83}, {-13, 87},
    {-19, 94}, {1, 70}, {0, 72}, {-5, 74}, {18, 59}, {-8, 102}, {-15, 100}, {0, 95},
    {-4, 75}, {2, 72}, {-11, 75}, {-3, 71}, {15, 46}, {-13, 69}, {0, 62}, {0, 65},
    {21, 37}, {-15, 72}, {9, 57}, {16, 54}, {0, 62}, {12, 72},
    /* 166..196 */
    {24, 0}, {15, 9}, {8, 25}, {13, 18}, {15, 9}, {13, 19}, {10, 37}, {12, 18},
    {6, 29}, {20, 33}, {15, 30}, {4, 45}, {1, 58}, {0, 62}, {7, 61}, {12, 38},
    {11, 45}, {15, 39}, {11, 42}, {13, 44}, {16, 45}, {12, 41}, {10, 49}, {30, 34},
    {18, 42}, {10, 55}, {17, 51}, {17, 46}, {0, 89}, {26, -19}, {22, -17},
    /* 197..226 */
    {26, -17}, {30, -25}, {28, -20}, {33, -23}, {37, -27}, {33, -23}, {40, -28}, {38, -17},
    {33, -11}, {40, -15}, {41, -6}, {38, 1}, {41, 17}, {30, -6}, {27, 3}, {26, 22},
    {37, -16}, {35, -4}, {38, -8}, {38, -3}, {37, 3}, {38, 5}, {42, 0}, {35, 16},
    {39, 22}, {14, 48}, {27, 37}, {21, 60}, {12, 68}, {2, 97},
    /* 227..251 */
    {-3, 71}, {-6, 42}, {-5, 50}, {-3, 54}, {-2, 62}, {0, 58}, {1, 63}, {-2, 72},
    {-1, 74}, {-9, 91}, {-5, 67}, {-5, 27}, {-3, 39}, {-2, 44}, {0, 46}, {-16, 64},
    {-8, 68}, {-10, 78}, {-6, 77}, {-10, 86}, {-12, 92}, {-15, 55}, {-10, 60}, {-6, 62},
    {-4, 65},
    /* 252..275 */
    {-12, 73}, {-8, 76}, {-7, 80}, {-9, 88}, {-17, 110}, {-11, 97}, {-20, 84}, {-11, 79},
    {-6, 73}, {-4, 74}, {-13, 86}, {-13, 96}, {-11, 97}, {-19, 117}, {-8, 78}, {-5, 33},
    {-4, 48}, {-2, 53}, {-3, 62}, {-13, 71}, {-10, 79}, {-12, 86}, {-13, 90}, {-14, 97},
    /* 276, end_of_slice_flag has no context */
    {0, 0},
    /* 277..307 */
    {-6, 93}, {-6, 84}, {-8, 79}, {0, 66}, {-1, 71}, {0, 62}, {-2, 60}, {-2, 59},
    {-5, 75}, {-3, 62}, {-4, 58}, {-9, 66}, {-1, 79}, {0, 71}, {3, 68}, {10, 44},
    {-7, 62}, {15, 36}, {14, 40}, {16, 27}, {12, 29}, {1, 44}, {20, 36}, {18, 32},
    {5, 42}, {1, 48}, {10, 62}, {17, 46}, {9, 64}, {-12, 104}, {-11, 97},
    /* 308..337 */
    {-16, 96}, {-7, 88}, {-8, 85}, {-7, 85}, {-9, 85}, {-13, 88}, {4, 66}, {-3, 77},
    {-3, 76}, {-6, 76}, {10, 58}, {-1, 76}, {-1, 83}, {-7, 99}, {-14, 95}, {2, 95},
    {0, 76}, {-5, 74}, {0, 70}, {-11, 75}, {1, 68}, {0, 65}, {-14, 73}, {3, 62},
    {4, 62}, {-1, 68}, {-13, 75}, {11, 55}, {5, 64}, {12, 70},
    /* 338..368 */
    {15, 6}, {6, 19}, {7, 16}, {12, 14}, {18, 13}, {13, 11}, {13, 15}, {15, 16},
    {12, 23}, {13, 23}, {15, 20}, {14, 26}, {14, 44}, {17, 40}, {17, 47}, {24, 17},
    {21, 21}, {25, 22}, {31, 27}, {22, 29}, {19, 35}, {14, 50}, {10, 57}, {7, 63},
    {-2, 77}, {-4, 82}, {-3, 94}, {9, 69}, {-12, 109}, {36, -35}, {36, -34},
    /* 369..398 */
    {32, -26}, {37, -30}, {44, -32}, {34, -18}, {34, -15}, {40, -15}, {33, -7}, {35, -5},
    {33, 0}, {38, 2}, {33, 13}, {23, 35}, {13, 58}, {29, -3}, {26, 0}, {22, 30},
    {31, -7}, {35, -15}, {34, -3}, {34, 3}, {36, -1}, {34, 5}, {32, 11}, {35, 5},
    {34, 12}, {39, 11}, {30, 29}, {34, 26}, {29, 39}, {19, 66},
    /* 399..435 */
    {31, 21}, {31, 31}, {25, 50},
    {-17, 120}, {-20, 112}, {-18, 114}, {-11, 85}, {-15, 92}, {-14, 89}, {-26, 71}, {-15, 81},
    {-14, 80}, {0, 68}, {-14, 70}, {-24, 56}, {-23, 68}, {-24, 50}, {-11, 74}, {23, -13},
    {26, -13}, {40, -15}, {49, -14}, {44, 3}, {45, 6}, {44, 34}, {33, 54}, {19, 82},
    {-3, 75}, {-1, 23}, {1, 34}, {1, 43}, {0, 54}, {-2, 55}, {0, 61}, {1, 64},
    {0, 68}, {-9, 92},
    /* 436..459 */
    {-14, 106}, {-13, 97}, {-15, 90}, {-12, 90}, {-18, 88}, {-10, 73}, {-9, 79}, {-14, 86},
    {-10, 73}, {-10, 70}, {-10, 69}, {-5, 66}, {-9, 64}, {-5, 58}, {2, 59}, {21, -10},
    {24, -11}, {28, -8}, {28, -1}, {29, 3}, {29, 9}, {35, 20}, {29, 36}, {14, 67},
};

static const uint8_t range_tab_lps[64][4] = {
    {128, 176, 208, 240}, {128, 167, 197, 227}, {128, 158, 187, 216}, {123, 150, 178, 205},
    {116, 142, 169, 195}, {111, 135, 160, 185}, {105, 128, 152, 175}, {100, 122, 144, 166},
    {95, 116, 137, 158}, {90, 110, 130, 150}, {85, 104, 123, 142}, {81, 99, 117, 135},
    {77, 94, 111, 128}, {73, 89, 105, 122}, {69, 85, 100, 116}, {66, 80, 95, 110},
    {62, 76, 90, 104}, {59, 72, 86, 99}, {56, 69, 81, 94}, {53, 65, 77, 89},
    {51, 62, 73, 85}, {48, 59, 69, 80}, {46, 56, 66, 76}, {43, 53, 63, 72},
    {41, 50, 59, 69}, {39, 48, 56, 65}, {37, 45, 54, 62}, {35, 43, 51, 59},
    {33, 41, 48, 56}, {32, 39, 46, 53}, {30, 37, 43, 50}, {29, 35, 41, 48},
    {27, 33, 39, 45}, {26, 31, 37, 43}, {24, 30, 35, 41}, {23, 28, 33, 39},
    {22, 27, 32, 37}, {21, 26, 30, 35}, {20, 24, 29, 33}, {19, 23, 27, 31},
    {18, 22, 26, 30}, {17, 21, 25, 28}, {16, 20, 23, 27}, {15, 19, 22, 25},
    {14, 18, 21, 24}, {14, 17, 20, 23}, {13, 16, 19, 22}, {12, 15, 18, 21},
    {12, 14, 17, 20}, {11, 14, 16, 19}, {11, 13, 15, 18}, {10, 12, 15, 17},
    {10, 12, 14, 16}, {9, 11, 13, 15}, {9, 11, 12, 14}, {8, 10, 12, 14},
    {8, 9, 11, 13}, {7, 9, 11, 12}, {7, 9, 10, 12}, {7, 8, 10, 11},
    {6, 8, 9, 11}, {6, 7, 9, 10}, {6, 7, 8, 9}, {2, 2, 2, 2},
};

static const uint8_t trans_idx_lps[64] = {
    0, 0, 1, 2, 2, 4, 4, 5, 6, 7, 8, 9, 9, 11, 11, 12,
    13, 13, 15, 15, 16, 16, 18, 18, 19, 19, 21, 21, 22, 22, 23, 24,
    24, 25, 26, 26, 27, 27, 28, 29, 29, 30, 30, 30, 31, 32, 32, 33,
    33, 33, 34, 34, 35, 35, 35, 36, 36, 36, 37, 37, 37, 38, 38, 63,
};

typedef struct {
    int state;
    int mps;
} context_t;

typedef struct {
    int range;
    int low;
    long outstanding;
    int first;
    long written;
    long newest_zero;
    int puts;
    int last_put;
    int record;
    long putbits;
    uint8_t *bytes;
    long byte_count;
    int bit_fill;
    context_t ctx[CONTEXTS];
} coder_t;

static uint64_t rng_state;

static uint32_t rnd(void) {
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return (uint32_t)(rng_state >> 11);
}

static int chance(int percent) { return (int)(rnd() % 100) < percent; }

/* coder of clause 9.3.4 */
static void write_bit(coder_t *c, int bit) {
    if (!bit) {
        c->newest_zero = c->written;
    }
    c->written++;
    if (!c->record) {
        return;
    }
    if (c->bit_fill == 0) {
        c->bytes[c->byte_count] = 0;
    }
    if (bit) {
        c->bytes[c->byte_count] |= (uint8_t)(0x80 >> c->bit_fill);
    }
    if (++c->bit_fill == 8) {
        c->bit_fill = 0;
        c->byte_count++;
    }
}

static void put_bit(coder_t *c, int bit) {
    c->puts++;
    c->last_put = bit;
    if (c->first) {
        c->first = 0;
    } else {
        write_bit(c, bit);
        c->putbits++;
    }
    while (c->outstanding > 0) {
        write_bit(c, 1 - bit);
        c->putbits++;
        c->outstanding--;
    }
}

static void renorm(coder_t *c) {
    while (c->range < 256) {
        if (c->low < 256) {
            put_bit(c, 0);
        } else if (c->low >= 512) {
            c->low -= 512;
            put_bit(c, 1);
        } else {
            c->low -= 256;
            c->outstanding++;
        }
        c->range <<= 1;
        c->low <<= 1;
    }
}

static void encode_decision(coder_t *c, int ctx_index, int bin) {
    context_t *ctx = &c->ctx[ctx_index];
    int lps = range_tab_lps[ctx->state][(c->range >> 6) & 3];
    c->range -= lps;
    if (bin != ctx->mps) {
        c->low += c->range;
        c->range = lps;
        if (ctx->state == 0) {
            ctx->mps = 1 - ctx->mps;
        }
        ctx->state = trans_idx_lps[ctx->state];
    } else if (ctx->state < 62) {
        ctx->state++;
    }
    renorm(c);
}

static void encode_bypass(coder_t *c, int bin) {
    c->low <<= 1;
    if (bin) {
        c->low += c->range;
    }
    if (c->low >= 1024) {
        put_bit(c, 1);
        c->low -= 1024;
    } else if (c->low < 512) {
        put_bit(c, 0);
    } else {
        c->low -= 512;
        c->outstanding++;
    }
}

static void encode_flush(coder_t *c) {
    c->range = 2;
    renorm(c);
    put_bit(c, (c->low >> 9) & 1);
    write_bit(c, (c->low >> 8) & 1);
    write_bit(c, 1);
}

static void encode_terminate(coder_t *c, int bin) {
    c->range -= 2;
    if (bin) {
        c->low += c->range;
        encode_flush(c);
    } else {
        renorm(c);
    }
}

static void init_slice(coder_t *c, int slice_qp) {
    int qp = slice_qp < 0 ? 0 : (slice_qp > 51 ? 51 : slice_qp);
    for (int i = 0; i < CONTEXTS; i++) {
        int pre = ((init_i[i][0] * qp) >> 4) + init_i[i][1];
        pre = pre < 1 ? 1 : (pre > 126 ? 126 : pre);
        if (pre <= 63) {
            c->ctx[i].state = 63 - pre;
            c->ctx[i].mps = 0;
        } else {
            c->ctx[i].state = pre - 64;
            c->ctx[i].mps = 1;
        }
    }
    c->range = 510;
    c->low = 0;
    c->outstanding = 0;
    c->first = 1;
    c->written = 0;
    c->newest_zero = -1;
    c->byte_count = 0;
    c->bit_fill = 0;
}

/* B of the slice, where the dropped first bit is one of the outstanding bits until it is put */
static long bit_position(const coder_t *c) {
    return c->written + c->outstanding - (c->first && c->outstanding > 0);
}

/* P(j) of the byte cap: bits written in front of the newest 0, where outstanding bits count
   as a 0 followed by ones */
static long bits_before_newest_zero(const coder_t *c) {
    if (c->outstanding > 0) {
        return c->written;
    }
    return c->newest_zero < 0 ? 0 : c->newest_zero;
}

typedef struct {
    int mb;
    long bytes;
    long tail;
    long bins;
} mark_t;

static mark_t marks[4096];

/* one regular entry and the bypass bins that follow it */
/* kinds: R regular, T terminate, E slice end, P I_PCM sample (ctx holds the byte), and the
   markers a (an aborted attempt starts), z (it ends, verdict number in ctx), w (wait for the
   verdict number in ctx before sending more) and h (drain the output, then stall it until the
   coder stops); bin of z and w is 1 when the outstanding run in
   front of the macroblock is above MB_RUN_SAFE */
typedef struct {
    char kind;
    int ctx;
    int bin;
    int mb_end;
    int bypass_count;
    char bypass[64];
} entry_t;

typedef struct {
    int job;
    int first_mb;
    int qp;
    int first_in_frame;
    int last_in_frame;
    int abort;
} slice_t;

static entry_t *entries;
static int entry_count;

static entry_t *add_entry(char kind, int ctx, int bin, int mb_end) {
    entry_t *e = &entries[entry_count++];
    if (entry_count >= MAX_ENTRIES) {
        fprintf(stderr, "too many entries\n");
        exit(1);
    }
    memset(e, 0, sizeof(*e));
    e->kind = kind;
    e->ctx = ctx;
    e->bin = bin;
    e->mb_end = mb_end;
    return e;
}

/* outcome of a bin on a scratch copy: 0 no put, 1 put of zero, 2 put of one,
   plus 4 when the interval still holds the midpoint */
static int probe(const coder_t *c, char kind, int ctx, int bin) {
    static coder_t scratch;
    memcpy(&scratch, c, sizeof(scratch));
    scratch.record = 0;
    scratch.puts = 0;
    if (kind == 'R') {
        encode_decision(&scratch, ctx, bin);
    } else {
        encode_bypass(&scratch, bin);
    }
    int keeps = scratch.low < 512 && scratch.low + scratch.range > 512;
    return (scratch.puts == 0 ? 0 : 1 + scratch.last_put) + (keeps ? 4 : 0);
}

/* prefer no put with the midpoint kept, then a put, then no put. A bin that puts nothing and
   leaves the interval below the midpoint ends the run with a 0 for certain, because every later
   bin without a put stays below it, so no carry could end the run. */
static int choose(int outcome0, int outcome1) {
    if (outcome0 == 4 || outcome1 == 4) {
        return outcome0 == 4 ? 0 : 1;
    }
    if (outcome0 == 0 && outcome1 == 0) {
        return 0;
    }
    if (outcome0 == 0 || outcome1 == 0) {
        return outcome0 == 0 ? 1 : 0;
    }
    return (int)(rnd() & 1);
}

/* bins chosen to hold a long outstanding run and to end it with the given bit */
static void directed_run(coder_t *c, int run_bits, int resolve_bit) {
    int ctx = 105 + (int)(rnd() % 20);
    int resolved = 0;
    for (int step = 0; !resolved && step < 4 * run_bits; step++) {
        entry_t *e = add_entry('R', ctx, 0, 0);
        e->bin = choose(probe(c, 'R', ctx, 0), probe(c, 'R', ctx, 1));
        encode_decision(c, ctx, e->bin);
        for (int i = 0; i < MAX_BYPASS && !resolved; i++) {
            int b0 = probe(c, 'B', 0, 0);
            int b1 = probe(c, 'B', 0, 1);
            int bin;
            if (c->outstanding >= run_bits && ((b0 & 3) == 1 + resolve_bit || (b1 & 3) == 1 + resolve_bit)) {
                bin = ((b0 & 3) == 1 + resolve_bit) ? 0 : 1;
                resolved = 1;
            } else {
                bin = choose(b0, b1);
            }
            e->bypass[e->bypass_count++] = (char)('0' + bin);
            encode_bypass(c, bin);
        }
    }
    if (!resolved) {
        fprintf(stderr, "directed run of %d bits not reached\n", run_bits);
        exit(1);
    }
}

/* bins of one macroblock that bring the outstanding run the given number of bits further. A
   regular bin and its bypass bins are tried again with another context whenever they leave the
   midpoint outside the interval, and once the run has started, whenever they put a bit. */
static void run_macroblock(coder_t *c, long events) {
    static coder_t saved;
    long target = c->outstanding + events;
    /* the terminate bin at the end takes 2 from the range and must neither put nor renormalize */
    while (c->outstanding < target || c->range < 258 || c->low + c->range - 2 <= 512) {
        memcpy(&saved, c, sizeof(saved));
        uint8_t partial = c->bytes[c->byte_count];
        int first_entry = entry_count;
        int attempt = 0;
        for (;;) {
            int ctx = (int)(rnd() % 276);
            entry_t *e = add_entry('R', ctx, 0, 0);
            e->bin = choose(probe(c, 'R', ctx, 0), probe(c, 'R', ctx, 1));
            encode_decision(c, ctx, e->bin);
            int run = c->outstanding < target ? MAX_BYPASS : (int)(rnd() % 8);
            for (int i = 0; i < run; i++) {
                int bin = choose(probe(c, 'B', 0, 0), probe(c, 'B', 0, 1));
                e->bypass[e->bypass_count++] = (char)('0' + bin);
                encode_bypass(c, bin);
            }
            int holds_midpoint = c->low < 512 && c->low + c->range > 512;
            if (holds_midpoint && (c->puts == saved.puts || saved.outstanding < 64)) {
                break;
            }
            memcpy(c, &saved, sizeof(saved));
            c->bytes[c->byte_count] = partial;
            entry_count = first_entry;
            if (++attempt == 1000) {
                fprintf(stderr, "outstanding run of %ld bits not reached\n", target);
                exit(1);
            }
        }
    }
    add_entry('T', 0, 0, 1);
    encode_terminate(c, 0);
}

static int bypass_percent = 25;
static int hold_slices = 0;

static void random_macroblock(coder_t *c, int hot_ctx[8], int hot_bin[8], int last_in_slice,
                               int size, int big) {
    int bins = 1 + (int)(rnd() % (size ? size : (chance(10) ? 600 : 60)));
    long start = bit_position(c);
    for (int b = 0; b < bins || (big && bit_position(c) - start <= MB_LIMIT_BITS + 200); b++) {
        int pick = (int)(rnd() % 8);
        int ctx;
        int bin;
        if (chance(70)) {
            ctx = hot_ctx[pick];
            bin = chance(97) ? hot_bin[pick] : 1 - hot_bin[pick];
        } else {
            ctx = (int)(rnd() % CONTEXTS);
            bin = (int)(rnd() & 1);
        }
        if (big && chance(50)) {
            ctx = (int)(rnd() % CONTEXTS);
            bin = (int)(rnd() & 1);
        }
        entry_t *e = add_entry('R', ctx, bin, 0);
        encode_decision(c, ctx, bin);
        if (chance(bypass_percent)) {
            int run = (int)(rnd() % (MAX_BYPASS + 1));
            for (int i = 0; i < run; i++) {
                int v = (int)(rnd() & 1);
                e->bypass[e->bypass_count++] = (char)('0' + v);
                encode_bypass(c, v);
            }
        }
    }
    add_entry('T', 0, last_in_slice, 1);
    encode_terminate(c, last_in_slice);
}

/* random bins until the macroblock has at least the given number of bits */
static void sized_macroblock(coder_t *c, long bits, int last_in_slice) {
    long start = bit_position(c);
    while (bit_position(c) - start < bits) {
        int ctx = (int)(rnd() % 276);
        int bin = (int)(rnd() & 1);
        entry_t *e = add_entry('R', ctx, bin, 0);
        encode_decision(c, ctx, bin);
        if (chance(bypass_percent)) {
            int run = (int)(rnd() % (MAX_BYPASS + 1));
            for (int i = 0; i < run; i++) {
                int v = (int)(rnd() & 1);
                e->bypass[e->bypass_count++] = (char)('0' + v);
                encode_bypass(c, v);
            }
        }
    }
    add_entry('T', 0, last_in_slice, 1);
    encode_terminate(c, last_in_slice);
}

/* macroblock k coded as I_PCM from the coder state before it */
static void pcm_macroblock(coder_t *c, int last_in_slice) {
    add_entry('R', 3 + (int)(rnd() % 3), 1, 0);
    encode_decision(c, entries[entry_count - 1].ctx, 1);
    add_entry('T', 0, 1, 0);
    encode_terminate(c, 1);
    while (c->bit_fill != 0) {
        write_bit(c, 0);
    }
    for (int i = 0; i < PCM_BYTES; i++) {
        int sample = (int)(rnd() & 0xff);
        add_entry('P', sample, i == PCM_BYTES - 1, 0);
        for (int b = 7; b >= 0; b--) {
            write_bit(c, (sample >> b) & 1);
        }
    }
    /* the flush left no bit that a carry can reach, so every bit so far counts as final */
    c->newest_zero = c->written;
    c->low = 0;
    c->range = 510;
    c->outstanding = 0;
    c->first = 1;
    add_entry('T', 0, last_in_slice, 1);
    encode_terminate(c, last_in_slice);
}

static int count_bins(const entry_t *e) {
    return (e->kind == 'R' || e->kind == 'T') ? 1 + e->bypass_count : 0;
}

static void hex_line(FILE *f, const uint8_t *bytes, long count) {
    fprintf(f, "D %ld ", count);
    for (long i = 0; i < count; i++) {
        fprintf(f, "%02x", bytes[i]);
    }
    fprintf(f, "\n");
}

int main(int argc, char **argv) {
    if (argc < 4) {
        fprintf(stderr,
                "usage: cabac_ref SEED TRACE_FILE EXPECT_FILE [SLICES [BYPASS_PERCENT [HOLD]]]\n");
        return 2;
    }
    rng_state = 0x9e3779b97f4a7c15ull ^ strtoull(argv[1], NULL, 0);
    rnd();
    FILE *trace = fopen(argv[2], "w");
    FILE *expect = fopen(argv[3], "w");
    int slices = argc > 4 ? atoi(argv[4]) : 12;
    bypass_percent = argc > 5 ? atoi(argv[5]) : 25;
    hold_slices = argc > 6 ? atoi(argv[6]) : 0;
    if (!trace || !expect) {
        perror("cabac_ref");
        return 1;
    }
    static coder_t coder;
    coder.bytes = malloc(MAX_BYTES);
    entries = malloc(sizeof(entry_t) * MAX_ENTRIES);
    long total_bins = 0;
    int first_mb = 0;
    int verdicts = 0;
    int previous_cut = 0;
    int pcm_count = 0;

    for (int s = 0; s < slices; s++) {
        slice_t slice = {0};
        slice.job = (int)(rnd() % 4);
        slice.first_mb = first_mb;
        slice.qp = s == 0 ? 0 : (s == 1 ? 51 : (int)(rnd() % 52));
        /* a slice QP above 51 initializes the contexts as 51 */
        if (s == 4) {
            slice.qp = 63;
        }
        slice.first_in_frame = chance(30);
        slice.last_in_frame = chance(30);
        /* slices 3 and 7 are cut by a flush and by a reset */
        slice.abort = (s == 3) ? 1 : ((s == 7) ? 2 : 0);
        /* a stream without bypass bins leaves the bypass channel idle throughout */
        int directed = bypass_percent > 0 && ((s == 2) || (s == 5));
        /* Slice 8 holds a run of about 8,700 outstanding bits that becomes final in a macroblock
           then aborted by its size, and slice 9 one of about 17,400 that passes MB_FINAL_LIMIT in
           a macroblock of small weight. */
        int long_run = bypass_percent > 0 && ((s == 8) || (s == 9));
        int mbs = directed ? (s == 5 ? 5 : 3) : (long_run ? (s == 8 ? 4 : 7) : 1 + (int)(rnd() % 6));
        /* With HOLD set, slices 1 and 4 fill the output hold. Four macroblocks build a run of
           about 11,600 outstanding bits, and the next one (marked h) releases it and adds about
           2,900 bits of its own, so that its data reaches the hold before its verdict. Two more
           such macroblocks follow. Slice 1 then builds a run of 2,900 bits and aborts a
           macroblock with a run of 3,300 bits and no data, so that the committed I_PCM form
           fills the hold. Slice 4 goes on with two more of about 2,900 bits, which fill it
           before their verdicts. */
        int hold_run = hold_slices && ((s == 1) || (s == 4));
        int run_mbs = 4;
        if (hold_run) {
            mbs = run_mbs + (s == 1 ? 4 : 5);
        }

        entry_count = 0;
        coder.record = 1;
        init_slice(&coder, slice.qp);
        int hot_ctx[8];
        int hot_bin[8];
        for (int i = 0; i < 8; i++) {
            hot_ctx[i] = (int)(rnd() % CONTEXTS);
            hot_bin[i] = (int)(rnd() & 1);
        }

        fprintf(trace, "S %d %d %d %d %d %d\n", slice.job, slice.first_mb, slice.qp,
                slice.first_in_frame, slice.last_in_frame, slice.abort);
        if (!slice.abort) {
            fprintf(expect, "SS %d %d %d %d %d\n", slice.job, slice.first_mb, slice.qp,
                    slice.first_in_frame, slice.last_in_frame);
        }
        long previous = 0;
        long slice_bins = 0;
        int counted = 0;
        if (s > 0 && previous_cut) {
            verdicts = 0;
        }
        previous_cut = slice.abort != 0;
        /* I_PCM in every place of a slice: first, last, middle and a slice of one macroblock */
        int forced = -1;
        if (!slice.abort && !directed && !long_run && !hold_run) {
            switch (s % 5) {
            case 0: forced = 0; break;
            case 1: forced = mbs - 1; break;
            case 2: forced = mbs / 2; break;
            case 3: mbs = 1; forced = 0; break;
            default: break;
            }
        }
        for (int mb = 0; mb < mbs; mb++) {
            int last = mb == mbs - 1;
            static coder_t saved;
            memcpy(&saved, &coder, sizeof(saved));
            uint8_t partial = coder.bytes[coder.byte_count];
            int first_entry = entry_count;
            long start_position = bit_position(&coder);
            long start_put = coder.putbits;
            if (hold_run && mb == run_mbs) {
                add_entry('h', 0, 0, 0);
            }
            if (hold_run && (mb < run_mbs || (s == 1 && mb == run_mbs + 3))) {
                run_macroblock(&coder, mb < run_mbs ? 3050 : 3300);
            } else if (hold_run) {
                sized_macroblock(&coder, 3100, last);
            } else if (long_run && mb < mbs - 1) {
                run_macroblock(&coder, 2900);
            } else if (long_run) {
                random_macroblock(&coder, hot_ctx, hot_bin, last, s == 8 ? 0 : 20, s == 8);
            } else if (directed && mb > 0 && !last) {
                /* slice 5 goes on with runs of 300 bits, ended by a carry and without one */
                if (mb == 1) {
                    directed_run(&coder, s == 2 ? 150 : 90, s == 2 ? 1 : 0);
                } else {
                    directed_run(&coder, 300, mb == 2 ? 1 : 0);
                }
                add_entry('T', 0, 0, 1);
                encode_terminate(&coder, 0);
            } else {
                /* a cut slice keeps its macroblocks below the limit */
                random_macroblock(&coder, hot_ctx, hot_bin, last, slice.abort ? 60 : 0,
                                  mb == forced);
            }
            long coded_bits = bit_position(&coder) - start_position;
            long final_bits = coder.putbits - start_put;
            verdicts++;
            int run_front = saved.outstanding > MB_RUN_SAFE;
            int converted = 0;
            if ((long_run && mb == mbs - 1) || (hold_run && mb >= run_mbs)) {
                printf("slice %d: %ld outstanding bits in front of macroblock %d, %ld final, %ld coded\n",
                       s, (long)saved.outstanding, mb, final_bits, coded_bits);
            }
            if (coded_bits > MB_LIMIT_BITS || final_bits > MB_FINAL_LIMIT) {
                /* the attempt is sent until its abort verdict, then the macroblock as I_PCM */
                add_entry('z', verdicts, run_front, 0);
                memmove(&entries[first_entry + 1], &entries[first_entry],
                        sizeof(entry_t) * (size_t)(entry_count - first_entry));
                memset(&entries[first_entry], 0, sizeof(entry_t));
                entries[first_entry].kind = 'a';
                entry_count++;
                counted = entry_count;
                memcpy(&coder, &saved, sizeof(coder));
                coder.bytes[coder.byte_count] = partial;
                pcm_macroblock(&coder, last);
                converted = 1;
                verdicts++;
                pcm_count++;
            }
            long weight = 0;
            for (; counted < entry_count; counted++) {
                slice_bins += count_bins(&entries[counted]);
                if (entries[counted].kind == 'R' || entries[counted].kind == 'T') {
                    weight += 2 + entries[counted].bypass_count;
                }
            }
            if (weight > MB_LIMIT_SAFE || run_front) {
                /* the flush of an I_PCM form may release the run before its end */
                add_entry('w', verdicts, run_front && !converted, 0);
                counted = entry_count;
            }
            long position = bit_position(&coder);
            marks[mb].mb = slice.first_mb + mb;
            marks[mb].bins = slice_bins;
            if (last) {
                marks[mb].tail = 0;
            } else {
                marks[mb].bytes = bits_before_newest_zero(&coder) / 8;
                marks[mb].tail = position - 8 * marks[mb].bytes;
            }
            long bits = position - previous;
            previous = position;
            if (!slice.abort) {
                fprintf(expect, "M %d %d %ld\n", slice.job, slice.first_mb + mb,
                        bits > 65535 ? 65535 : bits);
            }
        }
        add_entry('E', 0, 0, 0);

        /* alignment zeros after the stop bit */
        while (coder.bit_fill != 0) {
            write_bit(&coder, 0);
        }
        marks[mbs - 1].bytes = coder.byte_count;
        for (int i = 0; i < entry_count; i++) {
            entry_t *e = &entries[i];
            total_bins += count_bins(e);
            e->bypass[e->bypass_count] = 0;
            fprintf(trace, "%c %d %d %d %d %s\n", e->kind, e->ctx, e->bin, e->mb_end,
                    e->bypass_count, e->bypass_count ? e->bypass : "-");
        }
        if (!slice.abort) {
            for (int mb = 0; mb < mbs; mb++) {
                fprintf(expect, "K %d %d %ld %ld %ld\n", slice.job, marks[mb].mb, marks[mb].bytes,
                        marks[mb].tail, marks[mb].bins);
            }
            hex_line(expect, coder.bytes, coder.byte_count);
            fprintf(expect, "SE %d %d %d %d %d %ld\n", slice.job, slice.first_mb, slice.qp,
                    slice.first_in_frame, slice.last_in_frame, slice_bins);
        }
        first_mb += mbs;
    }
    fprintf(trace, "X\n");
    fprintf(expect, "X\n");
    fclose(trace);
    fclose(expect);
    printf("%d slices, %ld bins, %d macroblocks coded as I_PCM\n", slices, total_bins, pcm_count);
    return 0;
}
