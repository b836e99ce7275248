  // tests written for cover points that no other test reaches

  localparam int ERR_PROTOCOL = 3;

  // initialization flits that name the wrong sender on a port that is up
  task automatic test_link_error_protocol();
    int wrong[3] = '{0, 2, 3};
    int trials;
    setup_system(2);
    build_pools(2);
    traffic_on(4'b0011, 200);
    traffic_off("before the errors");
    trials = 0;
    foreach (wrong[i]) begin
      logic [255:0] init[$];
      logic [255:0] flit;
      flit = '0;
      flit[1:0] = 2'd2;
      flit[6:2] = 5'd16;
      flit[11:7] = 5'd8;
      flit[16:12] = 5'd16;
      flit[18:17] = 2'(wrong[i]);
      init.push_back(flit);
      apb_write(0, ADDR_ERR_STATUS, 32'hf);
      expect_errors(0, 4'b0000, "cleared");
      sys_inject(0, 0, init);
      wait_cycles(40);
      expect_errors(0, 4'b1000, $sformatf("initialization flit naming socket %0d", wrong[i]));
      expect_err_info(0, 0, ERR_PROTOCOL, $sformatf("ERR_INFO of an initialization flit naming socket %0d",
                                                    wrong[i]));
      expect_errors(1, 4'b0000, "the sending bridge");
      trials++;
    end

    // the port stays up with its credits
    apb_write(0, ADDR_ERR_STATUS, 32'hf);
    traffic_on(4'b0011, 300);
    traffic_off("after the errors");
    for (int s = 0; s < 2; s++) expect_errors(s, 4'b0000, "after the errors");
    check_memory(1);
    test_counts = $sformatf("trials=%0d ", trials);
  endtask
