// =============================================================================
// hf_route_gen.svh : Synthetic backbone-like route tables
// =============================================================================

class hf_route_gen;

  bit ipv6;
  bit [1:0] table_id;

  // Path pools keep chunk use inside the configured pools
  bit [63:0] paths16[$];
  bit [63:0] paths24[$];
  bit [63:0] paths32[$];
  bit [63:0] paths40[$];
  bit [63:0] paths48[$];
  bit [63:0] paths56[$];

  function new(bit [1:0] table_id, bit ipv6, bit reduced);
    int unsigned scale = reduced ? 1 : 12;
    this.table_id = table_id;
    this.ipv6 = ipv6;
    if (!ipv6) begin
      repeat (100 * scale) paths16.push_back({8'(1 + $urandom_range(222)), 8'($urandom), 48'd0});
      repeat (50 * scale) begin
        bit [63:0] base = paths16[$urandom_range(paths16.size()-1)];
        paths24.push_back(base | {16'd0, 8'($urandom), 40'd0});
      end
    end else begin
      bit [15:0] tops[4] = '{16'h2001, 16'h2400, 16'h2a00, 16'h2600};
      foreach (tops[i]) paths16.push_back({tops[i], 48'd0});
      repeat (24 * scale) begin
        paths32.push_back(paths16[$urandom_range(3)] | {16'd0, 16'($urandom), 32'd0});
      end
      repeat (60 * scale)
      paths40.push_back(paths32[$urandom_range(paths32.size()-1)] | {32'd0, 8'($urandom), 24'd0});
      repeat (12 * scale)
      paths48.push_back(paths40[$urandom_range(paths40.size()-1)] | {40'd0, 8'($urandom), 16'd0});
      repeat (10 * scale)
      paths56.push_back(paths48[$urandom_range(paths48.size()-1)] | {48'd0, 8'($urandom), 8'd0});
    end
  endfunction

  function bit [63:0] fill(bit [63:0] base, int unsigned from_bit);
    bit [63:0] r = {$urandom, $urandom};
    return base | (r & ~prefix_mask(from_bit));
  endfunction

  function void next(output bit [63:0] prefix, output int unsigned length);
    int unsigned pick = $urandom_range(999);
    if (!ipv6) begin
      if (pick < 2) length = 0;
      else if (pick < 40) length = 8 + $urandom_range(7);
      else if (pick < 340) length = 16 + $urandom_range(7);
      else if (pick < 950) length = 24;
      else length = 25 + $urandom_range(7);
      if (length <= 16) prefix = {8'(1 + $urandom_range(222)), 56'($urandom)};
      else if (length <= 24) prefix = fill(paths16[$urandom_range(paths16.size()-1)], 16);
      else prefix = fill(paths24[$urandom_range(paths24.size()-1)], 24);
    end else begin
      if (pick < 2) length = 0;
      else if (pick < 30) length = 16 + $urandom_range(15);
      else if (pick < 250) length = 32 + 4 * $urandom_range(3);
      else if (pick < 900) length = 48;
      else if (pick < 960) length = 49 + $urandom_range(7);
      else length = 57 + $urandom_range(7);
      if (length <= 16) prefix = paths16[$urandom_range(3)];
      else if (length <= 32) prefix = fill(paths16[$urandom_range(3)], 16);
      else if (length <= 40) prefix = fill(paths32[$urandom_range(paths32.size()-1)], 32);
      else if (length <= 48) prefix = fill(paths40[$urandom_range(paths40.size()-1)], 40);
      else if (length <= 56) prefix = fill(paths48[$urandom_range(paths48.size()-1)], 48);
      else prefix = fill(paths56[$urandom_range(paths56.size()-1)], 56);
    end
    prefix &= prefix_mask(length);
  endfunction

endclass
