// Otley-DC sequencer micro-program table

module odc_seq_table
  import odc_seq_pkg::*;
(
    input  cls_e              i_cls,
    input  logic              i_mode,
    input  logic [STEP_W-1:0] i_step,
    output uop_t              o_op
);

  always_comb begin
    o_op = '{
        hi: 1'b0,
        x_sel: X_KEEP,
        y_sel: Y_ZERO,
        sub: 1'b1,
        wr_a: 1'b0,
        emit: 1'b0,
        sel: SEL_ONLY,
        last: 1'b0,
        fmt: FMT_WIDE,
        flag: FLAG_NONE
    };

    // Every first op reads the source at its grant, and every high op that
    // follows it reads the words held in A at that grant
    if (i_step == '0) begin
      o_op.x_sel = X_OPND;
    end else if (i_step == STEP_W'(1)) begin
      o_op.x_sel = X_HOLD;
    end

    unique case (i_cls)
      // Frame time t0 kept in A, compensated t0 - b, local t0 - c
      CLS_FRAME: begin
        unique case (i_step)
          STEP_W'(0): begin
            o_op.y_sel = Y_PHASE;
            o_op.wr_a  = 1'b1;
          end
          STEP_W'(1): begin
            o_op.hi   = 1'b1;
            o_op.wr_a = 1'b1;
            o_op.emit = 1'b1;
            o_op.sel  = SEL_FRAME_T0;
          end
          STEP_W'(2): begin
            o_op.y_sel = Y_HOLD;
          end
          STEP_W'(3): begin
            o_op.hi   = 1'b1;
            o_op.emit = 1'b1;
            o_op.sel  = SEL_FRAME_COMP;
          end
          STEP_W'(4): begin
            o_op.y_sel = Y_C;
          end
          default: begin
            o_op.hi    = 1'b1;
            o_op.y_sel = Y_C;
            o_op.emit  = 1'b1;
            o_op.sel   = SEL_FRAME_LOCAL;
            o_op.last  = 1'b1;
          end
        endcase
      end

      // Time difference, one op for a 4-byte write
      CLS_TDIFF: begin
        o_op.flag = FLAG_RANGE;
        if (i_mode) begin
          o_op.y_sel = Y_B;
          o_op.emit  = 1'b1;
          o_op.last  = 1'b1;
          o_op.fmt   = FMT_SIGN;
        end else if (i_step == '0) begin
          o_op.y_sel = Y_B;
        end else begin
          o_op.hi    = 1'b1;
          o_op.y_sel = Y_HOLD;
          o_op.emit  = 1'b1;
          o_op.last  = 1'b1;
        end
      end

      // Port time t_k kept in A, loop difference in mode 1, local time
      CLS_PORT: begin
        unique case (i_step)
          STEP_W'(0): begin
            o_op.y_sel = Y_PHASE;
            o_op.wr_a  = 1'b1;
            o_op.emit  = 1'b1;
            o_op.sel   = SEL_PORT_TIME;
            o_op.fmt   = FMT_ZERO;
          end
          STEP_W'(1): begin
            o_op.x_sel = X_KEEP;
            if (i_mode) begin
              o_op.y_sel = Y_B;
            end else begin
              o_op.y_sel = Y_D;
              o_op.emit  = 1'b1;
              o_op.sel   = SEL_PORT_LOCAL;
              o_op.last  = 1'b1;
              o_op.fmt   = FMT_ZERO;
            end
          end
          STEP_W'(2): begin
            o_op.x_sel = X_SUM;
            o_op.y_sel = Y_HOLD;
            o_op.emit  = 1'b1;
            o_op.sel   = SEL_PORT_LOOP;
            o_op.fmt   = FMT_BORROW;
            o_op.flag  = FLAG_RANGE;
          end
          default: begin
            o_op.y_sel = Y_D;
            o_op.emit  = 1'b1;
            o_op.sel   = SEL_PORT_LOCAL;
            o_op.last  = 1'b1;
            o_op.fmt   = FMT_ZERO;
          end
        endcase
      end

      // LATCH timestamp
      CLS_LATCH: begin
        if (i_step == '0) begin
          o_op.y_sel = Y_PHASE;
        end else begin
          o_op.hi   = 1'b1;
          o_op.emit = 1'b1;
          o_op.last = 1'b1;
        end
      end

      // SYNC target T kept in A, pulse end T + c as a low word, remaining time T - d
      default: begin
        unique case (i_step)
          STEP_W'(0): begin
            o_op.y_sel = i_mode ? Y_ZERO : Y_B;
            o_op.sub   = 1'b0;
            o_op.wr_a  = 1'b1;
          end
          STEP_W'(1): begin
            o_op.hi   = 1'b1;
            o_op.sub  = 1'b0;
            o_op.wr_a = 1'b1;
            o_op.emit = 1'b1;
            o_op.sel  = SEL_SYNC_TARGET;
          end
          STEP_W'(2): begin
            o_op.y_sel = Y_HOLD;
            o_op.sub   = 1'b0;
            o_op.emit  = 1'b1;
            o_op.sel   = SEL_SYNC_END;
            o_op.fmt   = FMT_ZERO;
          end
          STEP_W'(3): begin
            o_op.y_sel = Y_D;
          end
          default: begin
            o_op.hi    = 1'b1;
            o_op.y_sel = Y_D;
            o_op.emit  = 1'b1;
            o_op.sel   = SEL_SYNC_REMAIN;
            o_op.last  = 1'b1;
            o_op.flag  = FLAG_SYNC;
          end
        endcase
      end
    endcase
  end

endmodule
