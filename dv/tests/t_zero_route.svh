// a /0 route of each family inserted, modified and deleted under lookups

task automatic t_zero_route();
  int id, status;
  int rounds = 1;
  int first_family = 0, last_family = 1;
  void'($value$plusargs("ROUNDS=%d", rounds));
  // one family per run when +FAMILY is given, so the two can run side by side
  if ($value$plusargs("FAMILY=%d", first_family)) last_family = first_family;
  init_table(1);

  // some routes for the /0 to sit under
  gen.set_range(0, 0, 32, 0);
  gen.set_range(1, 0, 64, 0);
  gen.set_range(0, 8, 8, 1);
  gen.set_range(0, 12, 12, 1);
  gen.set_range(0, 16, 32, 2);
  gen.set_range(1, 10, 10, 1);
  gen.set_range(1, 16, 64, 2);
  gen.nest_percent = 30;
  fill_routes(150);

  for (int round = 0; round < rounds; round++)
    for (int family = first_family; family <= last_family; family++) begin
      start_lookups(0, 40);
      repeat (100) @(posedge clk);
      send_cmd(OP_INSERT, family[0], 0, 0, 20'h0F000 + round * 2 + family, status);
      expect_status(status, ST_OK, $sformatf("insert of the /0 of family %0d", family));
      repeat (500) @(posedge clk);
      send_cmd(OP_MODIFY, family[0], 0, 0, 20'h0E000 + round * 2 + family, status);
      expect_status(status, ST_OK, $sformatf("modify of the /0 of family %0d", family));
      repeat (500) @(posedge clk);

      // a short route changing while the /0 is present
      post_cmd(OP_INSERT, family[0], 4, random_bits64() & length_mask(4), 20'h0D000, id);
      repeat (200) @(posedge clk);
      send_cmd(OP_DELETE, family[0], 0, 0, 0, status);
      expect_status(status, ST_OK, $sformatf("delete of the /0 of family %0d", family));
      wait_cmds();
      stop_lookups();
      drain();
      for (int i = 0; i < 50; i++) begin
        bit [47:0] rsp;
        lookup(family[0], key_address(family[0], random_bits64()), rsp);
      end
      foreach (model.routes[i])
        if (model.routes[i].length == 4) begin
          post_cmd(OP_DELETE, model.routes[i].family, 4, model.routes[i].prefix, 0, id);
          break;
        end
      wait_cmds();
    end
endtask
