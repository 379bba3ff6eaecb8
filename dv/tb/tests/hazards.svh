task automatic test_hazards();
  traffic_t t;
  line_t data;
  for (int i = 0; i < 6; i++) begin
    hot_set.push_back(64 * (3 + i / 3) + 64'(i * 7));
  end
  // write then read, read then write, and both in one cycle, on one line
  for (int round = 0; round < 50; round++) begin
    data = gen_line(pick_class('{10, 30, 20, 10, 20, 10}));
    case (round % 5)
      0: begin
        wr(8'd1, line_addr(3, 0), data);
        rd(8'd2, line_addr(3, 0));
      end
      1: begin
        rd(8'd2, line_addr(3, 0));
        wr(8'd1, line_addr(3, 0), data);
      end
      2: begin
        wr(8'd1, line_addr(3, 0), data, gen_strb(1));
        rd(8'd2, line_addr(3, 0));
        wr(8'd3, line_addr(3, 0), gen_line(DC_SMALL));
        rd(8'd4, line_addr(3, 0));
      end
      3: begin
        wr(8'd1, line_addr(3, 0), data);
        @(posedge clk iff (s_axi_awvalid && s_axi_awready));
        rd(8'd2, line_addr(3, 0));
      end
      default: begin
        wr(8'd1, line_addr(3, 0), data, gen_strb(3));
        wr(8'd5, line_addr(3, 0), gen_line(DC_ZERO), gen_strb(2));
        rd(8'd2, line_addr(3, 0), 1);
      end
    endcase
    repeat (tb_rand_range(3)) @(posedge clk);
  end
  wait_idle();
  t = default_traffic();
  t.hot_pct = 90;
  t.partial_pct = 30;
  t.burst_pct = 10;
  t.ids = 16;
  traffic(t, txns);
  wait_idle();
  readback_at_end = 1;
endtask
