// Notch filter bench

module tb_fe_notch;

  localparam int Spacing = 10;
  localparam int Words = 14;

  logic                                          clk;
  logic                                          rst_n;
  cg_pkg::cg_fe_word_t                           word_in;
  cg_pkg::cg_fe_word_t      [               1:0] word_out;
  cg_pkg::cg_fe_peer_t                           peer;
  cg_pkg::cg_fe_cascade_t                        cascade;
  cg_pkg::cg_fe_notch_cfg_t [               1:0] cfg;
  logic signed              [1:0][15:0]          z_re;
  logic signed              [1:0][15:0]          z_im;
  logic                     [1:0][31:0]          power;
  logic                     [               1:0] locked;
  logic                     [               1:0] applied;
  logic                     [               1:0] lock_evt;

  logic                     [              31:0] expect_q[$][Words];
  int                                            errors;
  int                                            checked;
  int                                            lock_changes;

  // Count the lock events
  always @(posedge clk) begin
    if (rst_n) lock_changes <= lock_changes + 32'(lock_evt[0]) + 32'(lock_evt[1]);
  end

  // verilator lint_off PINCONNECTEMPTY
  cg_fe_notch #(
      .Exclude(1'b0),
      .Cascade(1'b1)
  ) u_first (
      .clk         (clk),
      .rst_n       (rst_n),
      .word_i      (word_in),
      .peer_i      ('0),
      .cascade_i   (cascade),
      .cfg_i       (cfg[0]),
      .separation_i(16'd1638),
      .word_o      (word_out[0]),
      .peer_o      (peer),
      .cascade_o   (),
      .z_re_o      (z_re[0]),
      .z_im_o      (z_im[0]),
      .power_o     (power[0]),
      .locked_o    (locked[0]),
      .applied_o   (applied[0]),
      .lock_evt_o  (lock_evt[0])
  );

  cg_fe_notch #(
      .Exclude(1'b1),
      .Cascade(1'b0)
  ) u_second (
      .clk         (clk),
      .rst_n       (rst_n),
      .word_i      (word_out[0]),
      .peer_i      (peer),
      .cascade_i   ('0),
      .cfg_i       (cfg[1]),
      .separation_i(16'd1638),
      .word_o      (word_out[1]),
      .peer_o      (),
      .cascade_o   (cascade),
      .z_re_o      (z_re[1]),
      .z_im_o      (z_im[1]),
      .power_o     (power[1]),
      .locked_o    (locked[1]),
      .applied_o   (applied[1]),
      .lock_evt_o  (lock_evt[1])
  );
  // verilator lint_on PINCONNECTEMPTY

  initial clk = 1'b0;
  always #1 clk = ~clk;

  function automatic void compare(string what, int sample, logic [31:0] seen, logic [31:0] expected);
    checked++;
    if (seen !== expected) begin
      errors++;
      if (errors <= 20) begin
        $display("ERROR sample %0d: %s is %08x, expected %08x", sample, what, seen, expected);
      end
    end
  endfunction

  // Check the output of each notch against the reference
  int first_index;
  int second_index;
  always @(posedge clk) begin
    if (rst_n && word_out[0].valid) begin
      compare("notch 1 i", first_index, 32'(word_out[0].i) & 32'hFFFF, expect_q[first_index][2]);
      compare("notch 1 q", first_index, 32'(word_out[0].q) & 32'hFFFF, expect_q[first_index][3]);
      compare("notch 1 zs", first_index, {z_im[0], z_re[0]},
              {expect_q[first_index][7][15:0], expect_q[first_index][6][15:0]});
      compare("notch 1 power", first_index, power[0], expect_q[first_index][10]);
      compare("notch 1 locked", first_index, 32'(locked[0]), expect_q[first_index][12]);
      first_index++;
    end
  end

  // Check that notch 2 shows one sample's state in every cycle
  // A restart by the separation rule sets the state back in the last step of a sample, so a register
  // value that matches neither the last finished sample nor the one in flight is an error. Each
  // register is checked alone, because different registers may show different samples.
  function automatic bit second_state_is(int index, int field);
    case (field)
      0: return {z_im[1], z_re[1]} == {expect_q[index][9][15:0], expect_q[index][8][15:0]};
      1: return power[1] == expect_q[index][11];
      default: return 32'(locked[1]) == expect_q[index][13];
    endcase
  endfunction

  int between_checked;

  // Read notch 2 one cycle after its output, once the separation rule has acted
  logic second_seen_q;
  always @(posedge clk) begin
    second_seen_q <= rst_n && word_out[1].valid;
    if (rst_n && second_index > 0 && second_index <= expect_q.size()) begin
      between_checked++;
      for (int field = 0; field < 3; field++) begin
        if (!second_state_is(second_index - 1, field) &&
            !(second_index < expect_q.size() && second_state_is(second_index, field))) begin
          errors++;
          if (errors <= 10) begin
            $display("ERROR sample %0d: notch 2 shows z (%0d, %0d), power %0d, locked %0d, field %0d of no sample",
                     second_index, z_re[1], z_im[1], power[1], locked[1], field);
          end
        end
      end
    end
    if (rst_n && word_out[1].valid) begin
      compare("notch 2 i", second_index, 32'(word_out[1].i) & 32'hFFFF, expect_q[second_index][4]);
      compare("notch 2 q", second_index, 32'(word_out[1].q) & 32'hFFFF, expect_q[second_index][5]);
    end
    if (second_seen_q) begin
      compare("notch 2 zs", second_index, {z_im[1], z_re[1]},
              {expect_q[second_index][9][15:0], expect_q[second_index][8][15:0]});
      compare("notch 2 power", second_index, power[1], expect_q[second_index][11]);
      compare("notch 2 locked", second_index, 32'(locked[1]), expect_q[second_index][13]);
      second_index++;
    end
  end

  initial begin
    int file;
    string path;
    logic [31:0] row[Words];

    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "no +vectors= file");
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);
    if ($fscanf(file, "%h %h %h %h %h %h\n", row[0], row[1], row[2], row[3], row[4], row[5]) != 6) begin
      $fatal(1, "no settings line in %s", path);
    end
    for (int n = 0; n < 2; n++) begin
      cfg[n].mode        = row[n][1:0];
      cfg[n].radius      = 8'd230;
      cfg[n].mu          = 5'd8;
      cfg[n].power_shift = 4'd8;
      cfg[n].threshold   = 32'h0100_0000;
      cfg[n].init_re     = row[2+2*n][15:0];
      cfg[n].init_im     = row[3+2*n][15:0];
    end
    while (!$feof(file)) begin
      if ($fscanf(file, "%h %h %h %h %h %h %h %h %h %h %h %h %h %h\n", row[0], row[1], row[2], row[3],
                  row[4], row[5], row[6], row[7], row[8], row[9], row[10], row[11], row[12],
                  row[13]) != Words) begin
        break;
      end
      expect_q.push_back(row);
    end
    $fclose(file);
    $display("notch bench: %0d samples read", expect_q.size());

    errors = 0;
    checked = 0;
    between_checked = 0;
    lock_changes = 0;
    first_index = 0;
    second_index = 0;
    word_in = '0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    // Feed one sample every ten cycles or more, the first one committing the settings
    // A quarter of the gaps are stretched at random, so the error handed back from notch 2 is
    // checked at more than the tightest spacing.
    for (int n = 0; n < expect_q.size(); n++) begin
      @(negedge clk);
      word_in.valid  = 1'b1;
      word_in.commit = n == 0;
      word_in.i      = 12'(expect_q[n][0]);
      word_in.q      = 12'(expect_q[n][1]);
      @(negedge clk);
      word_in = '0;
      repeat (Spacing - 2) @(negedge clk);
      if ($urandom_range(3) == 0) repeat ($urandom_range(12, 1)) @(negedge clk);
      if (n % 1000 == 999) $display("notch bench: %0d samples fed, %0d errors", n + 1, errors);
    end
    repeat (40) @(negedge clk);

    $display("notch bench: notch 1 at (%0d, %0d), notch 2 at (%0d, %0d), %0d lock changes, %0d values compared",
             z_re[0], z_im[0], z_re[1], z_im[1], lock_changes, checked);
    $display("notch bench: notch 2 state checked in %0d cycles", between_checked);
    if (second_index != expect_q.size()) begin
      errors++;
      $display("ERROR %0d of %0d samples left notch 2", second_index, expect_q.size());
    end
    $display("%0d passed, %0d failed", errors == 0 ? 1 : 0, errors == 0 ? 0 : 1);
    $finish;
  end

endmodule
