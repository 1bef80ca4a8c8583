package tb_ram_pkg;

  // widest word of the geometries under test, rounded up
  localparam int unsigned RANDOM_W = 512;

  function automatic logic [RANDOM_W-1:0] random_bits();
    logic [RANDOM_W-1:0] bits = '0;
    for (int unsigned part = 0; part < RANDOM_W / 32; part++) begin
      bits = (bits << 32) | RANDOM_W'($urandom());
    end
    return bits;
  endfunction

endpackage
