  localparam int unsigned Classes = 4;

  logic rst_n;

  fv_buf_env #(
      .Classes(Classes)
  ) u_env (
      .clk_i   (clk_i),
      .choice_i(choice_i),
      .rst_no  (rst_n)
  );
