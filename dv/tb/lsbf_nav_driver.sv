// Landshut-BF navigation record driver

module lsbf_nav_driver (
    input  logic                    clk,
    input  logic                    rst_n,
    input  longint unsigned         cyc,
    output logic                    s_nav_tvalid,
    input  logic                    s_nav_tready,
    output logic            [159:0] s_nav_tdata
);

  longint unsigned sent = 0;
  longint unsigned last_taken_cyc = 0;

  // Motion of the train for streamed records
  bit streaming = 0;
  int stream_period = 4000;
  int stream_delay = 100;
  real stream_pos = 0.0;
  real stream_vel = 0.0;
  real stream_acc = 0.0;
  longint unsigned stream_cyc0 = 0;
  real sample_rate = 400.0e6;

  initial begin
    s_nav_tvalid = 1'b0;
    s_nav_tdata  = '0;
  end

  // Record fields in their units: timestamp, 2^-10 m, 2^-16 m/s, 2^-16 m/s^2
  function automatic logic [159:0] make_record(input logic [63:0] t_rec, input real pos_m,
                                               input real vel_mps, input real acc_mps2);
    logic [31:0] p = 32'($rtoi($floor(pos_m * 1024.0 + 0.5)));
    logic [31:0] v = 32'($rtoi($floor(vel_mps * 65536.0 + 0.5)));
    logic [31:0] a = 32'($rtoi($floor(acc_mps2 * 65536.0 + 0.5)));
    return {a, v, p, t_rec};
  endfunction

  // Offer one record, give up after a number of cycles
  task automatic send(input logic [159:0] record, input int max_wait, output bit taken);
    int waited = 0;
    taken = 0;
    s_nav_tvalid <= 1'b1;
    s_nav_tdata  <= record;
    forever begin
      @(posedge clk);
      if (!rst_n) break;
      if (s_nav_tvalid && s_nav_tready === 1'b1) begin
        taken = 1;
        sent++;
        last_taken_cyc = cyc;
        break;
      end
      waited++;
      if (waited >= max_wait) break;
    end
    s_nav_tvalid <= 1'b0;
    if (!taken) $display("[%0d] nav: record not taken after %0d cycles", cyc, waited);
  endtask

  // Position and velocity of the streamed motion at a bench cycle
  function automatic void motion_at(input longint unsigned at, output real pos_m,
                                    output real vel_mps);
    real tau = real'(longint'(at) - longint'(stream_cyc0)) / sample_rate;
    pos_m   = stream_pos + stream_vel * tau + stream_acc * tau * tau / 2.0;
    vel_mps = stream_vel + stream_acc * tau;
  endfunction

  // Stream records of a motion every period cycles, each stamped delay samples before now
  function automatic void stream(input longint unsigned cyc0, input real pos_m, input real vel_mps,
                                 input real acc_mps2, input int period, input int delay);
    stream_cyc0 = cyc0;
    stream_pos = pos_m;
    stream_vel = vel_mps;
    stream_acc = acc_mps2;
    stream_period = period;
    stream_delay = delay;
    streaming = 1;
  endfunction

  function automatic void stream_stop();
    streaming = 0;
  endfunction

endmodule
