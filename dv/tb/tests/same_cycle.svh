// a read and a write of one line taken in one cycle, read first
task automatic test_same_cycle();
  int unsigned rounds;
  int unsigned meetings[4];
  longint unsigned page;
  int unsigned line;
  int unsigned first;
  int unsigned kind;
  longint unsigned ar_time;
  longint unsigned w_time;
  line_t old_data;
  line_t data;
  strb_t strb;
  rounds = 96;
  meetings = '{0, 0, 0, 0};

  for (int round = 0; round < rounds; round++) begin
    kind = round % 4;
    page = 40 + round % 8;
    line = 4 + tb_rand_range(55);
    do begin
      old_data = gen_line(pick_class('{0, 30, 20, 10, 30, 10}));
    end while (old_data == '0);
    wr(8'd1, line_addr(page, line), old_data);
    wait_idle();

    // the new value must differ from the old one in a byte the write sets
    do begin
      case (kind)
        1: begin
          data = gen_line(DC_RANDOM);
          strb = gen_strb(1);
        end
        3: begin
          data = '0;
          strb = '1;
        end
        default: begin
          data = gen_line(pick_class('{0, 30, 20, 10, 30, 10}));
          strb = (kind == 2) ? gen_strb(3) : '1;
        end
      endcase
    end while (imc_ref_model_pkg::merge(old_data, data, strb) == old_data);

    // The W beat of a write can follow its AW at once, so the read is pushed in the cycle of
    // the AW handshake and the host model presents AR and W together at the next falling edge.
    wr(8'd2, line_addr(page, line), data, strb);
    @(posedge clk iff (s_axi_awvalid && s_axi_awready));
    first = (kind == 2) ? line - 2 : line;
    rd(8'd3, line_addr(page, first), (kind == 2) ? 3 : 0);
    fork
      begin
        @(posedge clk iff (s_axi_arvalid && s_axi_arready));
        ar_time = $time;
      end
      begin
        @(posedge clk iff (s_axi_wvalid && s_axi_wready));
        w_time = $time;
      end
    join
    if (ar_time == w_time) begin
      meetings[kind]++;
    end
    wait_idle();

    // the write took effect after the read
    rd(8'd4, line_addr(page, line));
    wait_idle();
  end

  // each kind of meeting happened, so its read was checked against the older data
  $display("same_cycle: meetings %0d full, %0d partial, %0d in a burst, %0d zero", meetings[0],
           meetings[1], meetings[2], meetings[3]);
  for (int k = 0; k < 4; k++) begin
    check(meetings[k] >= 8, $sformatf("kind %0d: read and write taken in one cycle %0d times of %0d",
                                      k, meetings[k], rounds / 4));
  end
  readback_at_end = 1;
endtask
