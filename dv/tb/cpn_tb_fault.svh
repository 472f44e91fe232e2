// RAM BACKDOOR REGISTRY
// Every RAM model instance registers through a bound hook (cpn_ram_hook) and
// flips its own bits when the injector names it.
string ram_path[$];
int ram_depth[$];
int ram_width[$];
int flip_target = -1;
int flip_word;
int flip_bit;
int flips_done;
event flip_event;

function automatic int register_ram(string path, int depth, int width);
  ram_path.push_back(path);
  ram_depth.push_back(depth);
  ram_width.push_back(width);
  return ram_path.size() - 1;
endfunction

function automatic bit contains(string text, string part);
  if (part.len() > text.len()) return 0;
  for (int i = 0; i + part.len() <= text.len(); i++) if (text.substr(i, i + part.len() - 1) == part) return 1;
  return 0;
endfunction

// FAULT INJECTOR
class cpn_fault;
  int unsigned flips;

  function int ram_total();
    return ram_path.size();
  endfunction

  // RAMs whose instance path contains the unit name, for example "cbuf" or "tbuf"
  function void select(string unit, ref int chosen[$]);
    chosen.delete();
    foreach (ram_path[i]) if (contains(ram_path[i], unit)) chosen.push_back(i);
  endfunction

  task flip(int ram, int word, int bit_index);
    int previous;
    previous = flips_done;
    flip_target = ram;
    flip_word = word;
    flip_bit = bit_index;
    ->flip_event;
    wait (flips_done != previous);
    flips++;
  endtask

  // One bit, or two neighbouring bits of one word, in many random words
  task upset(string unit, int words, bit pair);
    int chosen[$];
    int ram;
    int word;
    int position;
    select(unit, chosen);
    if (chosen.size() == 0) begin
      fail($sformatf("fault injector: no RAM model under a path with '%s'", unit));
      return;
    end
    repeat (words) begin
      ram = chosen[$urandom_range(chosen.size()-1)];
      word = $urandom_range(ram_depth[ram] - 1);
      position = $urandom_range(ram_width[ram] - 2);
      flip(ram, word, position);
      if (pair) flip(ram, word, position + 1);
    end
  endtask
endclass
