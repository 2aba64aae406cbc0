// ri_axi_cfg: knobs of the AXI memory agent. Latencies are in core cycles from address
// acceptance to the first data beat (read) or from the last W beat to B (write).
// Backpressure percentages give the share of cycles a ready is held low or a valid is
// withheld while a response is available.
class ri_axi_cfg;
  int rd_lat_min   = 4;
  int rd_lat_max   = 40;
  int wr_lat_min   = 2;
  int wr_lat_max   = 30;
  int ar_bp_pct;
  int aw_bp_pct;
  int w_bp_pct;
  int r_gap_pct;
  int b_gap_pct;
  bit r_interleave = 1;  // beats of bursts with different IDs may interleave
  bit reorder      = 1;  // pick among ready IDs at random (0: oldest first)

  // A random profile for one test run, drawn from the run's seed.
  function void randomize_profile();
    int kind = $urandom_range(3);
    case (kind)
      0: begin  // short latency, light backpressure
        rd_lat_min = 2;
        rd_lat_max = 12;
        wr_lat_min = 1;
        wr_lat_max = 8;
      end
      1: begin  // long random latency
        rd_lat_min = 20;
        rd_lat_max = 200;
        wr_lat_min = 10;
        wr_lat_max = 120;
      end
      2: begin  // fixed 200-cycle memory
        rd_lat_min = 200;
        rd_lat_max = 200;
        wr_lat_min = 200;
        wr_lat_max = 200;
      end
      default: begin
        rd_lat_min = 1;
        rd_lat_max = 60;
        wr_lat_min = 1;
        wr_lat_max = 60;
      end
    endcase
    ar_bp_pct    = $urandom_range(40);
    aw_bp_pct    = $urandom_range(40);
    w_bp_pct     = $urandom_range(40);
    r_gap_pct    = $urandom_range(30);
    b_gap_pct    = $urandom_range(30);
    r_interleave = $urandom_range(1);
    reorder      = 1;
  endfunction

  // Ideal memory: used where a test measures the block, not the bus.
  function void ideal();
    rd_lat_min = 1;
    rd_lat_max = 1;
    wr_lat_min = 1;
    wr_lat_max = 1;
    ar_bp_pct  = 0;
    aw_bp_pct  = 0;
    w_bp_pct   = 0;
    r_gap_pct  = 0;
    b_gap_pct  = 0;
  endfunction

  function string sprint();
    return $sformatf(
        "rd_lat %0d..%0d wr_lat %0d..%0d bp ar/aw/w %0d/%0d/%0d%% gaps r/b %0d/%0d%% il=%0d",
        rd_lat_min,
        rd_lat_max,
        wr_lat_min,
        wr_lat_max,
        ar_bp_pct,
        aw_bp_pct,
        w_bp_pct,
        r_gap_pct,
        b_gap_pct,
        r_interleave
    );
  endfunction
endclass
