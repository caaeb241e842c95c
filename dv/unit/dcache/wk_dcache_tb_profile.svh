// wk_dcache_tb_profile: timing behaviour of the AXI slave, changed in phases by the testbench:
// READY probabilities, gaps between responses, response latency in AXI cycles, interleaving of
// read bursts of different IDs, and whether write data may be taken before its address.
class wk_dcache_tb_profile;
  int unsigned ready_pct = 70;
  int unsigned gap_pct = 20;
  int unsigned lat_min = 1;
  int unsigned lat_max = 20;
  bit interleave = 0;
  bit w_before_aw = 0;
  string name = "default";

  function void randomize_phase(wk_rng rng);
    case (rng.range(
        0, 5
    ))
      0: begin
        name = "fast";
        ready_pct = 100;
        gap_pct = 0;
        lat_min = 0;
        lat_max = 2;
      end
      1: begin
        name = "slow";
        ready_pct = 30;
        gap_pct = 50;
        lat_min = 10;
        lat_max = 120;
      end
      2: begin
        name = "stall";
        ready_pct = 5;
        gap_pct = 80;
        lat_min = 50;
        lat_max = 300;
      end
      default: begin
        name = "mixed";
        ready_pct = rng.range(20, 100);
        gap_pct = rng.range(0, 60);
        lat_min = rng.range(0, 10);
        lat_max = lat_min + rng.range(0, 60);
      end
    endcase
    interleave  = rng.chance(50);
    w_before_aw = rng.chance(50);
  endfunction
endclass
