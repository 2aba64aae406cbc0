// ri_tb_bsch_win: the window buffer flags (o_win_full of the activation window) as the
// activation window chapter (Buffer barrier) and the dataflow chapter (Barriers) define
// them. A buffer becomes full a random time after it was freed (its next fill); a group
// with job_last for buffer b frees it as it passes the select stage, so the flag is low
// from t0 + 1, or later by a random release delay (a late window); it stays low at
// least one cycle. A flush or reset clears both flags. tick(c) gives the flags of cycle c.
class ri_tb_bsch_win;
  // knobs
  int unsigned fill_min;     // cycles from the release to full again
  int unsigned fill_max;
  int unsigned stall_pm;     // per mille of fills that take stall_min .. stall_max instead
  int unsigned stall_min;
  int unsigned stall_max;
  int unsigned late_max;     // release delay beyond t0 + 1: 0 .. late_max
  int unsigned late_pct;     // percent of releases that are late
  // state
  bit          full[2];
  bit          drop_pend[2];
  int unsigned drop_at[2];
  bit          fill_pend[2];
  int unsigned fill_at[2];
  int unsigned n_late;
  int unsigned n_release;

  function new();
    fill_min  = 0;
    fill_max  = 40;
    stall_pm  = 0;
    stall_min = 100;
    stall_max = 400;
    late_max  = 8;
    late_pct  = 30;
    n_late    = 0;
    n_release = 0;
    for (int b = 0; b < 2; b++) begin
      full[b]      = 1'b0;
      drop_pend[b] = 1'b0;
      drop_at[b]   = 0;
      fill_pend[b] = 1'b1;
      fill_at[b]   = 0;
    end
  endfunction

  function int unsigned fill_delay();
    if (stall_pm != 0 && $urandom_range(0, 999) < stall_pm)
      return $urandom_range(stall_min, stall_max);
    return $urandom_range(fill_min, fill_max);
  endfunction

  // flags of cycle c
  function void tick(input int unsigned c);
    for (int b = 0; b < 2; b++) begin
      if (drop_pend[b] && c >= drop_at[b]) begin
        full[b]      = 1'b0;
        drop_pend[b] = 1'b0;
        fill_pend[b] = 1'b1;
        fill_at[b]   = c + 1 + fill_delay();
      end else if (fill_pend[b] && c >= fill_at[b]) begin
        full[b]      = 1'b1;
        fill_pend[b] = 1'b0;
      end
    end
  endfunction

  // a group with job_last for buffer b was at the select input in cycle t0
  function void job_last_issued(input int unsigned b, input int unsigned t0);
    int unsigned late;
    late = 0;
    if (late_max != 0 && $urandom_range(0, 99) < late_pct) begin
      late = $urandom_range(1, late_max);
      n_late++;
    end
    n_release++;
    drop_pend[b] = 1'b1;
    drop_at[b]   = t0 + 1 + late;
  endfunction

  // flush or reset in cycle c: both flags low from c + 1, fills start again
  function void clear(input int unsigned c);
    for (int b = 0; b < 2; b++) begin
      full[b]      = 1'b0;
      drop_pend[b] = 1'b0;
      fill_pend[b] = 1'b1;
      fill_at[b]   = c + 2 + fill_delay();
    end
  endfunction
endclass
