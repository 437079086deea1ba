// Spike replay test of tb_top, included in its module body

  // objcopy -O verilog image: "@address" lines, then bytes in hex
  task automatic load_image(string path);
    /*verilator no_inline_task*/
    int        fd = $fopen(path, "r");
    string     token;
    bit [47:0] address = '0;
    int        bytes = 0;
    if (fd == 0) env.fail($sformatf("cannot open image %s", path));
    while ($fscanf(fd, "%s", token) == 1) begin
      if (token.substr(0, 0) == "@") begin
        // atohex returns a signed int, which would sign-extend addresses from 0x80000000
        void'($sscanf(token, "@%h", address));
      end else begin
        env.poke(address, 8'(token.atohex()));
        address++;
        bytes++;
      end
    end
    $fclose(fd);
    env.note($sformatf("loaded %0d bytes from %s", bytes, path));
  endtask

  task automatic load_replay(string path);
    /*verilator no_inline_task*/
    int         fd = $fopen(path, "r");
    string      line;
    int         index = -1;
    int         count = 0;
    if (fd == 0) env.fail($sformatf("cannot open replay %s", path));
    while ($fgets(line, fd) > 0) begin
      string         kind;
      bit [63:0]     first;
      bit [63:0]     second;
      bit [63:0]     third;
      int            number;
      int            size;
      spike_effect_t effect;
      string         text;
      kind = line.substr(0, 0);
      case (kind)
        "I": begin
          bit [31:0]  insn;
          bit [2:0]   frm;
          prog_item_t item;
          void'($sscanf(line, "I %h %h %h %h", insn, first, second, frm));
          item = vec_item(insn, first, second, $sformatf("spike insn %0d", count));
          item.frm = frm;
          index = env.prog.size();
          env.add(item);
          count++;
        end
        "V": begin
          void'($sscanf(line, "V %d %h", number, effect.value));
          effect.kind = "V";
          effect.number = number;
          env.add_effect(index, effect);
          env.spike_vreg[number] = effect.value;
        end
        "C": begin
          void'($sscanf(line, "C %h %h", number, first));
          effect.kind = "C";
          effect.number = number;
          effect.value = VLEN'(first);
          env.add_effect(index, effect);
        end
        "X": begin
          void'($sscanf(line, "X %h", first));
          effect.kind = "X";
          effect.value = VLEN'(first);
          env.add_effect(index, effect);
        end
        "W": begin
          void'($sscanf(line, "W %h %d %h", first, size, second));
          effect.kind = "W";
          effect.addr = first;
          effect.size = size;
          effect.value = VLEN'(second);
          env.add_effect(index, effect);
        end
        "S": begin
          void'($sscanf(line, "S %h %d %h", first, size, second));
          env.add(scalar_item(IT_SCALAR_ST, first, size, second));
        end
        default: ;
      endcase
    end
    $fclose(fd);
    env.note($sformatf("replaying %0d vector instructions from %s", count, path));
  endtask

  // Programs run at 0x8000_0000 with the TLB mapping addresses one to one.
  // Registers start at zero as in Spike.
  task automatic test_spike();
    /*verilator no_inline_task*/
    string replay;
    string image;
    int    mismatches = 0;
    if (!$value$plusargs("replay=%s", replay)) env.fail("+replay=<file> is required");
    if (!$value$plusargs("image=%s", image)) env.fail("+image=<file> is required");

    env.mem.delete();
    env.model.mem.delete();
    env.model.pages.delete();
    for (int k = 0; k < 4; k++)
      env.map(64'h8000_0000 + 64'(k * HUGE_BYTES), 48'h8000_0000 + 48'(k * HUGE_BYTES), 1'b1);
    env.map(VA_INIT, PA_INIT);
    env.map(VA_DUMP, PA_DUMP);
    load_image(image);
    env.add_register_init();
    load_replay(replay);
    finish();

    for (int r = 0; r < 32; r++) begin
      bit [VLEN-1:0] seen;
      for (int b = 0; b < VLENB; b++) seen[8*b+:8] = env.peek(PA_DUMP + 48'(r * VLENB + b));
      if (seen != env.spike_vreg[r]) begin
        $display("v%0d at the end: Spike %h block %h", r, env.spike_vreg[r], seen);
        mismatches++;
      end
    end
    if (mismatches != 0) env.fail($sformatf("%0d registers differ from Spike at the end", mismatches));
  endtask
