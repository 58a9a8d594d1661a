// Inclusion at every filter write: each cluster that holds the written line has its presence bit.
module ihn_tb_incl_mon
  import ihn_pkg::*;
  import ihn_tb_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input pipe_op_t  sf_op_s5,
    input sf_write_t dec_sf_write_s5
);

  // A holder left out by a write must be on its way to I, by a snoop that this write's
  // transaction or victim sends, or by its own write-back. It may keep the line until then.
  typedef struct {
    int     port;
    int     index;
    longint since;
  } owed_t;

  owed_t owed [$];

  always @(posedge clk) begin
    if (rst_n !== 1'b1 || home_in_reset) begin
      owed.delete();
    end else begin
      // Holders that have let the line go
      for (int i = owed.size() - 1; i >= 0; i--) begin
        if (line_state[owed[i].port][owed[i].index] == LS_I) begin
          owed.delete(i);
        end else if (cfg_inclusion_limit != 0 &&
                     longint'(cycle) - owed[i].since > longint'(cfg_inclusion_limit)) begin
          fail($sformatf("inclusion: port %0d holds line 0x%0h in %s %0d cycles after a filter write left out its presence bit",
                         owed[i].port, pool_line[owed[i].index],
                         line_state[owed[i].port][owed[i].index].name(), cycle - owed[i].since));
          owed.delete(i);
        end
      end

      // The request's own line, with the slice taken from its address
      if (dec_sf_write_s5.valid === 1'b1 && sf_op_s5.valid === 1'b1 &&
          sf_op_s5.kind inside {PK_NEW, PK_RERUN} && set_of(line_of(sf_op_s5.req.addr)) == sf_op_s5.set) begin
        line_addr_t line;
        line = line_from(slice_of(line_of(sf_op_s5.req.addr)), sf_op_s5.set, dec_sf_write_s5.entry.tag);
        if (pool_index.exists(line)) begin
          int index;
          index = pool_index[line];
          incl_writes++;
          for (int p = 0; p < NUM_CPORTS; p++) begin
            if (line_state[p][index] != LS_I && (dec_sf_write_s5.entry.state == ST_I ||
                                                 !dec_sf_write_s5.entry.presence[p])) begin
              owed.push_back('{port: p, index: index, since: longint'(cycle)});
            end
          end
        end
      end
    end
  end

endmodule

bind ihn_sf ihn_tb_incl_mon u_tb_incl_mon (.*);
