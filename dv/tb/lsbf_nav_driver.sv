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

  initial begin
    s_nav_tvalid = 1'b0;
    s_nav_tdata  = '0;
  end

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
        break;
      end
      waited++;
      if (waited >= max_wait) break;
    end
    s_nav_tvalid <= 1'b0;
    if (!taken) $display("[%0d] nav: record not taken after %0d cycles", cyc, waited);
  endtask

endmodule
