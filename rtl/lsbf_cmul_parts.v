// Complex multiplier partial products

module lsbf_cmul_parts #(
    parameter A_W      = 16,
    parameter B_W      = 18,
    parameter A_COPIES = 0,
    parameter SAVED    = 0
) (
    input  wire                   clk,
    input  wire [        A_W-1:0] a_re,
    input  wire [        A_W-1:0] a_im,
    input  wire [        B_W-1:0] b_re,
    input  wire [        B_W-1:0] b_im,
    output wire [4*(A_W+B_W)+3:0] re_parts,
    output wire [4*(A_W+B_W)+3:0] im_parts
);

  // The b operand is split into a signed upper and an unsigned lower half, so
  // the products are half-width. Both halves are recoded into radix-4 Booth
  // digits before their register, so the product stage starts from registered
  // digit selects instead of a recoder. The a operand is taken a cycle after b
  // and goes straight into the products, or with A_COPIES set it is taken
  // with b into a register of its own for each product.
  localparam LO_W = B_W / 2;
  localparam HI_W = B_W - LO_W;
  localparam LO_PROD_W = A_W + LO_W + 1;
  localparam HI_PROD_W = A_W + HI_W;
  localparam OUT_W = A_W + B_W + 1;
  localparam HI_DIGITS = (HI_W + 1) / 2;
  localparam LO_DIGITS = (LO_W + 2) / 2;
  localparam DIGITS = (HI_DIGITS > LO_DIGITS) ? HI_DIGITS : LO_DIGITS;

  // Leave the digit bits that never vary out of the registers
  // The top digit of an odd-width signed half never selects 2a, and the top
  // digit of the unsigned half is never negative and selects 2a only when
  // that half has an odd width.
  localparam HI_TOP_TWO = (HI_W % 2 == 0) ? 1 : 0;
  localparam LO_TOP_TWO = (LO_W % 2 == 1) ? 1 : 0;
  localparam HI_KEPT_W = 3 * HI_DIGITS - 1 + HI_TOP_TWO;
  localparam LO_KEPT_W = 3 * LO_DIGITS - 2 + LO_TOP_TWO;
  localparam LO_LOW_W = 3 * (LO_DIGITS - 1);
  localparam N_ROW = HI_DIGITS + LO_DIGITS + 2;

  // Real products, bit 1 naming the imaginary part of a and bit 0 that of b
  localparam RR = 0;
  localparam RI = 1;
  localparam IR = 2;
  localparam II = 3;
  localparam N_PRODUCT = 4;

  // Recode a signed multiplier into digits {two, one, negative}, lowest first
  function [3*DIGITS-1:0] recode;
    input [2*DIGITS-1:0] value;
    integer digit;
    reg low;
    reg mid;
    reg high;
    begin
      for (digit = 0; digit < DIGITS; digit = digit + 1) begin
        low = (digit == 0) ? 1'b0 : value[2*digit-1];
        mid = value[2*digit];
        high = value[2*digit+1];
        recode[3*digit+:3] = {(high & ~mid & ~low) | (~high & mid & low), mid ^ low, high};
      end
    end
  endfunction

  // Pick the varying bits of each half's digits
  function [HI_KEPT_W-1:0] hi_kept;
    /* verilator lint_off UNUSEDSIGNAL */
    input [3*DIGITS-1:0] digits;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      hi_kept = digits[HI_KEPT_W-1:0];
    end
  endfunction

  function [LO_KEPT_W-1:0] lo_kept;
    /* verilator lint_off UNUSEDSIGNAL */
    input [3*DIGITS-1:0] digits;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      lo_kept = {LO_KEPT_W{1'b0}};
      lo_kept[LO_LOW_W-1:0] = digits[LO_LOW_W-1:0];
      lo_kept[LO_LOW_W] = digits[LO_LOW_W+1];
      if (LO_TOP_TWO == 1) lo_kept[LO_KEPT_W-1] = digits[LO_LOW_W+2];
    end
  endfunction

  // Recode each half of b, then register the digits once for each product
  // A digit depends on its own three bits only, so the lower digits of the
  // widened value are those of the half itself.
  wire [3*DIGITS-1:0] hi_re_digits = recode(
      {{(2 * DIGITS - HI_W) {b_re[B_W-1]}}, b_re[B_W-1:LO_W]}
  );
  wire [3*DIGITS-1:0] hi_im_digits = recode(
      {{(2 * DIGITS - HI_W) {b_im[B_W-1]}}, b_im[B_W-1:LO_W]}
  );
  wire [3*DIGITS-1:0] lo_re_digits = recode({{(2 * DIGITS - LO_W) {1'b0}}, b_re[LO_W-1:0]});
  wire [3*DIGITS-1:0] lo_im_digits = recode({{(2 * DIGITS - LO_W) {1'b0}}, b_im[LO_W-1:0]});

  // Form the half-width partial products from the digits
  wire [N_PRODUCT*HI_PROD_W-1:0] hi_sums;
  wire [N_PRODUCT*LO_PROD_W-1:0] lo_sums;

  wire [N_PRODUCT*OUT_W-1:0] saved_sums;
  wire [N_PRODUCT*OUT_W-1:0] saved_carries;

  genvar product;
  genvar digit;
  genvar row_index;
  generate
    for (product = 0; product < N_PRODUCT; product = product + 1) begin : g_product
      wire [A_W-1:0] a;
      wire [3*HI_DIGITS-1:0] hi_digits;
      wire [3*LO_DIGITS-1:0] lo_digits;
      wire [HI_PROD_W-1:0] hi_a = {{(HI_PROD_W - A_W) {a[A_W-1]}}, a};
      wire [LO_PROD_W-1:0] lo_a = {{(LO_PROD_W - A_W) {a[A_W-1]}}, a};
      wire [HI_PROD_W*(HI_DIGITS+1)-1:0] hi_rows;
      wire [LO_PROD_W*(LO_DIGITS+1)-1:0] lo_rows;
      wire [HI_PROD_W-1:0] hi_ones;
      wire [LO_PROD_W-1:0] lo_ones;
      reg [HI_PROD_W-1:0] hi_sum;
      reg [LO_PROD_W-1:0] lo_sum;
      integer row;

      // Keep each copy, so that synthesis does not merge the copies of two
      // products back into one register that drives both.
      (* keep *) reg [HI_KEPT_W-1:0] hi_digits_reg;
      (* keep *) reg [LO_KEPT_W-1:0] lo_digits_reg;

      always @(posedge clk) begin
        hi_digits_reg <= (product % 2 == 1) ? hi_kept(hi_im_digits) : hi_kept(hi_re_digits);
        lo_digits_reg <= (product % 2 == 1) ? lo_kept(lo_im_digits) : lo_kept(lo_re_digits);
      end

      // Restore the constant digit bits
      assign hi_digits[3*HI_DIGITS-2:0] = hi_digits_reg[3*HI_DIGITS-2:0];
      assign hi_digits[3*HI_DIGITS-1] = (HI_TOP_TWO == 1) ? hi_digits_reg[HI_KEPT_W-1] : 1'b0;
      assign lo_digits[LO_LOW_W-1:0] = lo_digits_reg[LO_LOW_W-1:0];
      assign lo_digits[LO_LOW_W] = 1'b0;
      assign lo_digits[LO_LOW_W+1] = lo_digits_reg[LO_LOW_W];
      assign lo_digits[LO_LOW_W+2] = (LO_TOP_TWO == 1) ? lo_digits_reg[LO_KEPT_W-1] : 1'b0;

      // Take a straight from the port or from this product's own copy
      if (A_COPIES == 1) begin : g_a_copy
        (* keep *) reg [A_W-1:0] a_reg;

        always @(posedge clk) begin
          a_reg <= (product / 2 == 1) ? a_im : a_re;
        end

        assign a = a_reg;
      end else begin : g_a_port
        assign a = (product / 2 == 1) ? a_im : a_re;
      end

      // Select 0, a or 2a per digit, inverted for a negative digit
      for (digit = 0; digit < HI_DIGITS; digit = digit + 1) begin : g_hi_digit
        wire negative = hi_digits[3*digit];
        wire one = hi_digits[3*digit+1];
        wire two = hi_digits[3*digit+2];
        wire [HI_PROD_W-1:0] multiple = two ? hi_a << 1 : (one ? hi_a : {HI_PROD_W{1'b0}});

        assign hi_rows[digit*HI_PROD_W+:HI_PROD_W] = (multiple ^ {HI_PROD_W{negative}}) << (2 * digit);
        assign hi_ones[2*digit+:2] = {1'b0, negative};
      end

      for (digit = 0; digit < LO_DIGITS; digit = digit + 1) begin : g_lo_digit
        wire negative = lo_digits[3*digit];
        wire one = lo_digits[3*digit+1];
        wire two = lo_digits[3*digit+2];
        wire [LO_PROD_W-1:0] multiple = two ? lo_a << 1 : (one ? lo_a : {LO_PROD_W{1'b0}});

        assign lo_rows[digit*LO_PROD_W+:LO_PROD_W] = (multiple ^ {LO_PROD_W{negative}}) << (2 * digit);
        assign lo_ones[2*digit+:2] = {1'b0, negative};
      end

      // Add the ones that complete each inverted row
      assign hi_ones[HI_PROD_W-1:2*HI_DIGITS] = {(HI_PROD_W - 2 * HI_DIGITS) {1'b0}};
      assign lo_ones[LO_PROD_W-1:2*LO_DIGITS] = {(LO_PROD_W - 2 * LO_DIGITS) {1'b0}};
      assign hi_rows[HI_DIGITS*HI_PROD_W+:HI_PROD_W] = hi_ones;
      assign lo_rows[LO_DIGITS*LO_PROD_W+:LO_PROD_W] = lo_ones;

      always @* begin
        hi_sum = {HI_PROD_W{1'b0}};
        for (row = 0; row <= HI_DIGITS; row = row + 1) begin
          hi_sum = hi_sum + hi_rows[row*HI_PROD_W+:HI_PROD_W];
        end
        lo_sum = {LO_PROD_W{1'b0}};
        for (row = 0; row <= LO_DIGITS; row = row + 1) begin
          lo_sum = lo_sum + lo_rows[row*LO_PROD_W+:LO_PROD_W];
        end
      end

      assign hi_sums[product*HI_PROD_W+:HI_PROD_W] = hi_sum;
      assign lo_sums[product*LO_PROD_W+:LO_PROD_W] = lo_sum;

      // Reduce the rows of both halves to a sum and a carry word
      if (SAVED == 1) begin : g_saved
        wire [OUT_W*N_ROW-1:0] rows;
        reg  [      OUT_W-1:0] saved_sum;
        reg  [      OUT_W-1:0] saved_carry;
        reg  [      OUT_W-1:0] saved_row;

        for (row_index = 0; row_index <= HI_DIGITS; row_index = row_index + 1) begin : g_hi_wide
          wire [HI_PROD_W-1:0] narrow = hi_rows[row_index*HI_PROD_W+:HI_PROD_W];
          wire sign = (row_index < HI_DIGITS) ? narrow[HI_PROD_W-1] : 1'b0;

          assign rows[row_index*OUT_W+:OUT_W] = {
            {(OUT_W - HI_PROD_W - LO_W) {sign}}, narrow, {LO_W{1'b0}}
          };
        end

        for (row_index = 0; row_index <= LO_DIGITS; row_index = row_index + 1) begin : g_lo_wide
          wire [LO_PROD_W-1:0] narrow = lo_rows[row_index*LO_PROD_W+:LO_PROD_W];
          wire sign = (row_index < LO_DIGITS) ? narrow[LO_PROD_W-1] : 1'b0;

          assign rows[(HI_DIGITS+1+row_index)*OUT_W+:OUT_W] = {
            {(OUT_W - LO_PROD_W) {sign}}, narrow
          };
        end

        always @* begin
          saved_sum   = rows[0+:OUT_W];
          saved_carry = rows[OUT_W+:OUT_W];
          for (row = 2; row < N_ROW; row = row + 1) begin
            saved_row = rows[row*OUT_W+:OUT_W];
            {saved_sum, saved_carry} = {
              saved_sum ^ saved_carry ^ saved_row,
              ((saved_sum & saved_carry) | (saved_sum & saved_row) | (saved_carry & saved_row)) << 1
            };
          end
        end

        assign saved_sums[product*OUT_W+:OUT_W] = saved_sum;
        assign saved_carries[product*OUT_W+:OUT_W] = saved_carry;
      end else begin : g_halves
        assign saved_sums[product*OUT_W+:OUT_W] = {OUT_W{1'b0}};
        assign saved_carries[product*OUT_W+:OUT_W] = {OUT_W{1'b0}};
      end
    end
  endgenerate

  reg [HI_PROD_W-1:0] rr_hi_reg;
  reg [LO_PROD_W-1:0] rr_lo_reg;
  reg [HI_PROD_W-1:0] ii_hi_reg;
  reg [LO_PROD_W-1:0] ii_lo_reg;
  reg [HI_PROD_W-1:0] ri_hi_reg;
  reg [LO_PROD_W-1:0] ri_lo_reg;
  reg [HI_PROD_W-1:0] ir_hi_reg;
  reg [LO_PROD_W-1:0] ir_lo_reg;

  always @(posedge clk) begin
    rr_hi_reg <= hi_sums[RR*HI_PROD_W+:HI_PROD_W];
    rr_lo_reg <= lo_sums[RR*LO_PROD_W+:LO_PROD_W];
    ii_hi_reg <= hi_sums[II*HI_PROD_W+:HI_PROD_W];
    ii_lo_reg <= lo_sums[II*LO_PROD_W+:LO_PROD_W];
    ri_hi_reg <= hi_sums[RI*HI_PROD_W+:HI_PROD_W];
    ri_lo_reg <= lo_sums[RI*LO_PROD_W+:LO_PROD_W];
    ir_hi_reg <= hi_sums[IR*HI_PROD_W+:HI_PROD_W];
    ir_lo_reg <= lo_sums[IR*LO_PROD_W+:LO_PROD_W];
  end

  // Align the partial products to the output width
  wire [OUT_W-1:0] rr_hi_ext = {
    {(OUT_W - HI_PROD_W - LO_W) {rr_hi_reg[HI_PROD_W-1]}}, rr_hi_reg, {LO_W{1'b0}}
  };
  wire [OUT_W-1:0] ii_hi_ext = {
    {(OUT_W - HI_PROD_W - LO_W) {ii_hi_reg[HI_PROD_W-1]}}, ii_hi_reg, {LO_W{1'b0}}
  };
  wire [OUT_W-1:0] ri_hi_ext = {
    {(OUT_W - HI_PROD_W - LO_W) {ri_hi_reg[HI_PROD_W-1]}}, ri_hi_reg, {LO_W{1'b0}}
  };
  wire [OUT_W-1:0] ir_hi_ext = {
    {(OUT_W - HI_PROD_W - LO_W) {ir_hi_reg[HI_PROD_W-1]}}, ir_hi_reg, {LO_W{1'b0}}
  };
  wire [OUT_W-1:0] rr_lo_ext = {{(OUT_W - LO_PROD_W) {rr_lo_reg[LO_PROD_W-1]}}, rr_lo_reg};
  wire [OUT_W-1:0] ii_lo_ext = {{(OUT_W - LO_PROD_W) {ii_lo_reg[LO_PROD_W-1]}}, ii_lo_reg};
  wire [OUT_W-1:0] ri_lo_ext = {{(OUT_W - LO_PROD_W) {ri_lo_reg[LO_PROD_W-1]}}, ri_lo_reg};
  wire [OUT_W-1:0] ir_lo_ext = {{(OUT_W - LO_PROD_W) {ir_lo_reg[LO_PROD_W-1]}}, ir_lo_reg};

  // Register each product as a sum and a carry word
  // The carry-propagate add then moves into the adder that joins the
  // products. Synthesis drops the half product registers, which drive nothing.
  reg [OUT_W-1:0] rr_sum_reg;
  reg [OUT_W-1:0] rr_carry_reg;
  reg [OUT_W-1:0] ii_sum_reg;
  reg [OUT_W-1:0] ii_carry_reg;
  reg [OUT_W-1:0] ri_sum_reg;
  reg [OUT_W-1:0] ri_carry_reg;
  reg [OUT_W-1:0] ir_sum_reg;
  reg [OUT_W-1:0] ir_carry_reg;

  always @(posedge clk) begin
    rr_sum_reg   <= saved_sums[RR*OUT_W+:OUT_W];
    rr_carry_reg <= saved_carries[RR*OUT_W+:OUT_W];
    ii_sum_reg   <= saved_sums[II*OUT_W+:OUT_W];
    ii_carry_reg <= saved_carries[II*OUT_W+:OUT_W];
    ri_sum_reg   <= saved_sums[RI*OUT_W+:OUT_W];
    ri_carry_reg <= saved_carries[RI*OUT_W+:OUT_W];
    ir_sum_reg   <= saved_sums[IR*OUT_W+:OUT_W];
    ir_carry_reg <= saved_carries[IR*OUT_W+:OUT_W];
  end

  // The real part is the first pair less the second, the imaginary part the sum of all four
  // With SAVED set a pair is the sum and carry word of one product.
  assign re_parts = (SAVED == 1) ? {ii_carry_reg, ii_sum_reg, rr_carry_reg, rr_sum_reg} :
      {ii_lo_ext, ii_hi_ext, rr_lo_ext, rr_hi_ext};
  assign im_parts = (SAVED == 1) ? {ir_carry_reg, ir_sum_reg, ri_carry_reg, ri_sum_reg} :
      {ir_lo_ext, ir_hi_ext, ri_lo_ext, ri_hi_ext};

endmodule
