module tb_top_meter
  import alr_pkg::*;
  import tb_top_pkg::*;
#(
    parameter int unsigned OUTPUTS_W = 64
) (
    input logic                               i_clk,
    input logic                               i_rst_n,
    input logic                               i_flush,
    input logic                               i_start_valid,
    input logic                               i_start_ready,
    input frame_tag_t                         i_start_frame,
    input logic                               i_fd_mb_valid,
    input logic                               i_fd_mb_ready,
    input logic                               i_info_valid,
    input logic          [   COEF_SLOT_W-1:0] i_info_slot,
    input mb_luma_info_t                      i_info,
    input logic          [    COEF_SLOTS-1:0] i_coef_luma_free,
    input logic                               i_reg_valid,
    input logic                               i_reg_ready,
    input logic          [REG_LANE_CNT_W-1:0] i_reg_count,
    input reg_entry_t    [     REG_LANES-1:0] i_reg_entries,
    input logic                               i_byp_valid,
    input logic                               i_byp_ready,
    input logic          [BYP_LANE_CNT_W-1:0] i_byp_count,
    input logic                               i_out_valid,
    input logic                               i_out_ready,
    input logic                               i_report_valid,
    input frame_report_t                      i_report,
    input logic          [    UNIT_COUNT-1:0] i_gate_enable,
    input logic          [    UNIT_COUNT-1:0] i_unit_busy,
    input logic          [    UNIT_COUNT-1:0] i_gated_clk,
    input logic          [     OUTPUTS_W-1:0] i_unit_outputs
);

  localparam unit_e DUTY_UNIT[DUTY_UNITS] = '{UNIT_CD, UNIT_FD, UNIT_REC, UNIT_CABAC};

  longint unsigned             cycle;
  frame_stat_t                 open_frame        [ JOB_SLOTS];
  frame_stat_t                 done_frame        [ JOB_SLOTS];
  longint unsigned             enabled_total     [UNIT_COUNT];
  longint unsigned             enabled_at_start  [ JOB_SLOTS] [UNIT_COUNT];
  longint unsigned             enabled_at_done   [UNIT_COUNT];
  longint unsigned             last_done_cycle;
  longint unsigned             starts;
  bit                          slot_started      [ JOB_SLOTS];

  // reconstruction loop
  longint unsigned             loop_accepted;
  longint unsigned             info_count;
  longint unsigned             last_info_cycle;
  longint unsigned             wait_since_info;
  longint unsigned             empty_since_info;
  longint unsigned             loop_enabled_since[         2];

  // bin channels
  logic            [JOB_W-1:0] coder_job;
  longint unsigned             bypass_declared;
  longint unsigned             bypass_sent;
  longint unsigned             bypass_withdrawn;
  longint unsigned             pcm_seen;

  // bins since the last macroblock end, and those of the macroblock before
  longint unsigned             segment_regular;
  longint unsigned             segment_bypass;
  longint unsigned             previous_regular;
  longint unsigned             previous_bypass;
  bit                          pcm_open;

  // quiet window
  bit                          quiet_on = 1'b0;

  function automatic void clear();
    for (int s = 0; s < JOB_SLOTS; s++) begin
      open_frame[s].valid = 1'b0;
      done_frame[s].valid = 1'b0;
    end
    loop_accepted      = 0;
    info_count         = 0;
    last_info_cycle    = cycle;
    wait_since_info    = 0;
    empty_since_info   = 0;
    loop_enabled_since = '{default: 0};
    bypass_declared    = 0;
    bypass_sent        = 0;
    bypass_withdrawn   = 0;
    pcm_seen           = 0;
    segment_regular    = 0;
    segment_bypass     = 0;
    previous_regular   = 0;
    previous_bypass    = 0;
    pcm_open           = 1'b0;
  endfunction

  function automatic void release_slot(logic [JOB_W-1:0] slot);
    slot_started[slot] = 1'b0;
  endfunction

  function automatic frame_stat_t take(logic [JOB_W-1:0] slot);
    frame_stat_t stat;
    stat                   = done_frame[slot];
    done_frame[slot].valid = 1'b0;
    return stat;
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle           = 0;
      starts          = 0;
      slot_started    = '{default: 1'b0};
      last_done_cycle = 0;
      for (int u = 0; u < UNIT_COUNT; u++) begin
        enabled_total[u]   = 0;
        enabled_at_done[u] = 0;
      end
      clear();
    end else begin
      cycle++;
      for (int u = 0; u < UNIT_COUNT; u++) begin
        enabled_total[u] += longint'(i_gate_enable[u]);
      end

      if (i_start_valid && i_start_ready) begin
        slot_started[i_start_frame.job] = 1'b1;
        starts++;
      end

      if (i_flush) begin
        clear();
      end else begin
        // frame start
        if (i_start_valid && i_start_ready) begin
          frame_stat_t stat;
          stat                                = '{default: 0};
          stat.valid                          = 1'b1;
          stat.start_cycle                    = cycle;
          open_frame[i_start_frame.job]       = stat;
          enabled_at_start[i_start_frame.job] = enabled_total;
        end

        // macroblocks leaving the loop, less the wait for coefficient slots
        if (i_fd_mb_valid && i_fd_mb_ready) begin
          loop_accepted++;
        end
        if (loop_accepted > info_count) begin
          bit waiting;
          waiting = !i_coef_luma_free[info_count%COEF_SLOTS];
          // an idle loop also waits while it collects the slots of the macroblocks it holds
          if (!i_unit_busy[UNIT_FD] && !i_unit_busy[UNIT_REC]) begin
            for (longint unsigned k = info_count + 1; k < loop_accepted; k++) begin
              if (!i_coef_luma_free[k%COEF_SLOTS]) waiting = 1'b1;
            end
          end
          if (waiting) wait_since_info++;
        end else begin
          empty_since_info++;
        end

        // fd and rec cycles go to the macroblock that leaves the loop next
        loop_enabled_since[0] += longint'(i_gate_enable[UNIT_FD]);
        loop_enabled_since[1] += longint'(i_gate_enable[UNIT_REC]);
        if (i_info_valid) begin
          logic            [JOB_W-1:0] slot;
          longint unsigned             interval;
          slot = i_info.pos.job;
          if (longint'(i_info_slot) != info_count % COEF_SLOTS) begin
            $error("meter: macroblock %0d of the loop wrote slot %0d, expected %0d", info_count,
                   i_info_slot, info_count % COEF_SLOTS);
          end
          interval = cycle - last_info_cycle - wait_since_info - empty_since_info;
          if (open_frame[slot].valid) begin
            open_frame[slot].mbs++;
            for (int d = 0; d < 2; d++) begin
              open_frame[slot].loop_enabled[d] += loop_enabled_since[d];
            end
            open_frame[slot].intervals++;
            open_frame[slot].loop_sum += interval;
            open_frame[slot].slot_wait += wait_since_info;
            open_frame[slot].loop_empty += empty_since_info;
            if (interval > open_frame[slot].loop_max) begin
              open_frame[slot].loop_max    = interval;
              open_frame[slot].loop_max_mb = int'(i_info.pos.mb_addr);
            end
          end
          info_count++;
          last_info_cycle    = cycle;
          wait_since_info    = 0;
          empty_since_info   = 0;
          loop_enabled_since = '{default: 0};
        end

        // bins by frame, from the regular channel's own count of bypass bins
        if (i_reg_valid && i_reg_ready) begin
          for (int lane = 0; lane < int'(i_reg_count); lane++) begin
            reg_entry_t entry;
            entry = i_reg_entries[lane];
            if (entry.kind == REG_SLICE_START) begin
              coder_job        = entry.slice.job;
              segment_regular  = 0;
              segment_bypass   = 0;
              previous_regular = 0;
              previous_bypass  = 0;
            end
            if (entry.kind inside {REG_BIN, REG_TERMINATE}) begin
              open_frame[coder_job].bin_count++;
              segment_regular++;
            end
            open_frame[coder_job].bin_count += longint'(entry.bypass_count);
            bypass_declared += longint'(entry.bypass_count);
            segment_bypass += longint'(entry.bypass_count);

            // the two bins before the first sample are the I_PCM mb_type and its terminate bin.
            // bins before them since the last macroblock end belong to the withdrawn coding, and
            // when there are none, that coding was sent whole and is the segment before.
            if (entry.kind == REG_PCM) begin
              if (!pcm_open) begin
                if (segment_regular > 2 || segment_bypass > 0) begin
                  open_frame[coder_job].withdrawn_bins += segment_regular - 2 + segment_bypass;
                  bypass_withdrawn += segment_bypass;
                end else begin
                  open_frame[coder_job].withdrawn_bins += previous_regular + previous_bypass;
                  bypass_withdrawn += previous_bypass;
                end
                open_frame[coder_job].pcm_macroblocks++;
                pcm_seen++;
              end
              open_frame[coder_job].pcm_entries++;
              pcm_open = !entry.bin;
            end
            if (entry.mb_end) begin
              previous_regular = segment_regular;
              previous_bypass  = segment_bypass;
              segment_regular  = 0;
              segment_bypass   = 0;
            end
          end
        end
        if (i_byp_valid && i_byp_ready) begin
          bypass_sent += longint'(i_byp_count);
        end
        if (i_gate_enable[UNIT_CABAC]) begin
          open_frame[coder_job].coder_clocked++;
        end
        if (i_reg_valid || i_byp_valid || i_unit_busy[UNIT_CABAC]) begin
          open_frame[coder_job].coder_cycles++;
          if (i_out_valid && !i_out_ready) begin
            open_frame[coder_job].output_stall++;
          end else if (!i_reg_valid && !i_byp_valid) begin
            open_frame[coder_job].input_starve++;
          end
        end

        // frame done, its window starts at the later of its start and the previous report
        if (i_report_valid) begin
          frame_stat_t stat;
          stat = open_frame[i_report.job];
          if (!stat.valid) begin
            $error("meter: report for job slot %0d without a frame start", i_report.job);
          end
          stat.done_cycle = cycle;
          if (stat.start_cycle > last_done_cycle) begin
            stat.window_start = stat.start_cycle;
            for (int d = 0; d < DUTY_UNITS; d++) begin
              stat.enabled[d] = enabled_total[DUTY_UNIT[d]]
                  - enabled_at_start[i_report.job][DUTY_UNIT[d]];
            end
          end else begin
            stat.window_start = last_done_cycle;
            for (int d = 0; d < DUTY_UNITS; d++) begin
              stat.enabled[d] = enabled_total[DUTY_UNIT[d]] - enabled_at_done[DUTY_UNIT[d]];
            end
          end
          done_frame[i_report.job]       = stat;
          open_frame[i_report.job].valid = 1'b0;
          last_done_cycle                = cycle;
          enabled_at_done                = enabled_total;
        end
      end
    end
  end

  // power: nothing outside the register block moves once the queue has drained
  for (genvar unit = 0; unit < UNIT_COUNT; unit++) begin : g_edges
    always @(posedge i_gated_clk[unit]) begin
      if (quiet_on) begin
        $error("meter: clock of unit %0d ticks in the quiet window", unit);
      end
    end
  end

  a_quiet_busy :
  assert property (@(posedge i_clk) quiet_on |-> (i_unit_busy == '0) && (i_gate_enable == '0))
  else
    $error("meter: unit busy %b, gate enable %b in the quiet window", i_unit_busy, i_gate_enable);

  a_quiet_stable :
  assert property (@(posedge i_clk) quiet_on |-> $stable(i_unit_outputs))
  else $error("meter: unit outputs change in the quiet window");

  task automatic quiet(int unsigned cycles);
    @(posedge i_clk);
    quiet_on = 1'b1;
    repeat (cycles) @(posedge i_clk);
    quiet_on = 1'b0;
    if (pcm_seen == 0 && bypass_declared != bypass_sent) begin
      $error("meter: %0d bypass bins announced on the regular channel, %0d sent", bypass_declared,
             bypass_sent);
    end

    // withdrawn bypass bins may or may not have been sent
    if (pcm_seen != 0 && bypass_sent + bypass_withdrawn < bypass_declared) begin
      $error(
          "meter: %0d bypass bins announced on the regular channel, %0d of them withdrawn, %0d sent",
          bypass_declared, bypass_withdrawn, bypass_sent);
    end
  endtask

endmodule
