// asap7 memory macros, footprint in square micrometres
// kinds 0 to 7 are one-port macros and kinds 8 and 9 register files.
// fakeregfile_128x64 is not offered. The power strips of its abstract end
// 0.024 um from its edge pins on M4, and the router cannot reach those pins
// without spacing violations.
function integer macro_depth;
  input integer kind;
  begin
    case (kind)
      0: macro_depth = 256;
      1: macro_depth = 64;
      2: macro_depth = 256;
      3: macro_depth = 256;
      4: macro_depth = 256;
      5: macro_depth = 128;
      6: macro_depth = 256;
      7: macro_depth = 512;
      8: macro_depth = 64;
      default: macro_depth = 32;
    endcase
  end
endfunction

function integer macro_width;
  input integer kind;
  begin
    case (kind)
      0: macro_width = 256;
      1: macro_width = 256;
      2: macro_width = 128;
      3: macro_width = 64;
      4: macro_width = 34;
      5: macro_width = 64;
      6: macro_width = 32;
      7: macro_width = 8;
      8: macro_width = 64;
      default: macro_width = 46;
    endcase
  end
endfunction

function integer macro_area;
  input integer kind;
  begin
    case (kind)
      0: macro_area = 2793;
      1: macro_area = 1556;
      2: macro_area = 1404;
      3: macro_area = 702;
      4: macro_area = 375;
      5: macro_area = 361;
      6: macro_area = 351;
      7: macro_area = 176;
      8: macro_area = 234;
      default: macro_area = 102;
    endcase
  end
endfunction

function integer macro_tiles;
  input integer kind;
  input integer depth;
  input integer width;
  begin
    macro_tiles = ((depth + macro_depth(kind) - 1) / macro_depth(kind)) *
        ((width + macro_width(kind) - 1) / macro_width(kind));
  end
endfunction

// smallest total area among kinds first to last, then fewest tiles
function integer macro_pick;
  input integer first;
  input integer last;
  input integer depth;
  input integer width;
  integer kind;
  integer cost;
  integer best_cost;
  begin
    macro_pick = first;
    best_cost  = macro_tiles(first, depth, width) * macro_area(first);
    for (kind = first + 1; kind <= last; kind = kind + 1) begin
      cost = macro_tiles(kind, depth, width) * macro_area(kind);
      if ((cost < best_cost) || ((cost == best_cost) && (macro_tiles(
              kind, depth, width
          ) < macro_tiles(
              macro_pick, depth, width
          )))) begin
        macro_pick = kind;
        best_cost  = cost;
      end
    end
  end
endfunction
