// Register byte-enable tests, included in tb_tests.

  // Writes to the TC/VC map, one byte lane at a time, and to the AER mask and
  // severity of every function with full, partial and empty byte enables. Each
  // register is read back after every write, and the model checks the value.
  // Random traffic runs after the map's lanes were written separately, so a lane
  // written without its strobe would also show as a TLP on the wrong VC.
  task automatic test_cfg_strobes();
    int map;
    map = reg_address(0, REG_VC_MAP);

    // TC/VC map
    apb_read(map);
    apb_write(map, {16'h0, 8'hff, ~8'(tc_vc1)}, 'h2);
    apb_read(map);
    apb_write(map, {16'h0, 8'h5a, 8'(tc_vc1)}, 'h1);
    apb_read(map);
    apb_write(map, {16'h0, 8'h00, ~8'(tc_vc1)}, 'h0);
    apb_read(map);
    apb_write(map, {16'h0, 8'hff, ~8'(tc_vc1)}, 'h2);
    apb_read(map);
    traffic(MIX_RANDOM, (tlps_per_port > 0) ? tlps_per_port : 40, 4);
    drain();

    // AER mask and severity
    for (int func = 0; func < NUM_PORTS; func++) begin
      for (int index = 0; index < 2; index++) begin
        int address;
        address = reg_address(func, (index == 0) ? REG_UE_SEVERITY : REG_UE_MASK);
        apb_read(address);
        apb_write(address, 32'h0000_0000, 'hf);
        apb_read(address);
        apb_write(address, 32'hffff_ffff, 'h4);
        apb_read(address);
        apb_write(address, 32'h0000_0000, 'h8);
        apb_read(address);
        apb_write(address, 32'h0000_1000, 'h2);
        apb_read(address);
        apb_write(address, 32'h0000_0000, 'h4);
        apb_read(address);
        apb_write(address, 32'hffff_ffff, 'hf);
        apb_read(address);
        apb_write(address, (index == 0) ? 32'h0046_0000 : 32'h0040_0000, 'hf);
        apb_read(address);
      end
    end
  endtask
