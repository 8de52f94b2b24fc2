// Coverage tests

// Solver fallback on weak training: a faint mast and the highest threshold
task automatic cov_test_fallback_weak();
  real power_db[4] = '{-40.0, 0.0, 0.0, 0.0};
  real u[4] = '{0.15, 0.0, 0.0, 0.0};
  longint boundary;
  longint ready;
  logic [31:0] stat;

  elem_plane_clear();
  adp_scene(1, power_db, u, 15.0, ADP_LEVEL_DBFS);
  reg_write(ADP_REG_Q_THRESH, 32'h0000_FFFF);
  reg_write(CTL_REG_INT_STAT, 32'h001F_FFFF);
  adp_frame(boundary);
  adp_declare(32'd1, boundary);
  adp_collect(32'd1, 0, ready);
  reg_read(adp_beam(0, ADP_TRAIN_STAT), stat);
  $display("[%0d] cov: faint mast, WEAK %0d FALLBACK %0d", cyc_now(), stat[9], stat[10]);
  reg_write(CTL_REG_SHADOW_CTRL, 32'h100);
  reg_write(ADP_REG_Q_THRESH, 32'h0000_1000);
  wait_cycles(200);
endtask

// Solver fallback without loading: one element silent gives the triangle a zero diagonal
task automatic cov_test_fallback_unloaded();
  real power_db[4] = '{0.0, 0.0, 0.0, 0.0};
  real u[4] = '{0.15, 0.0, 0.0, 0.0};
  longint boundary;
  longint ready;
  logic [31:0] stat;

  reg_write(ADP_REG_LOAD, 32'h0000_0000);
  elem_plane_clear();
  elem_fault(2 % N_ELEM, 0, 1);
  adp_scene(1, power_db, u, 15.0, ADP_LEVEL_DBFS);
  adp_frame(boundary);
  adp_declare(32'd1, boundary);
  adp_collect(32'd1, 0, ready);
  reg_read(adp_beam(0, ADP_TRAIN_STAT), stat);
  $display("[%0d] cov: silent element without loading, WEAK %0d FALLBACK %0d", cyc_now(), stat[9],
           stat[10]);

  // Back to the reset settings
  elem_fault(2 % N_ELEM, 0, 0);
  reg_write(CTL_REG_SHADOW_CTRL, 32'h100);
  reg_write(ADP_REG_LOAD, 32'h0000_0010);
  wait_cycles(200);
endtask

task automatic run_cov_test(input string name, output bit found);
  found = 1;
  case (name)
    "cov_fallback_weak": cov_test_fallback_weak();
    "cov_fallback_unloaded": cov_test_fallback_unloaded();
    default: found = 0;
  endcase
  if (found) $display("[%0d] cov: test %s body done", cyc_now(), name);
endtask
