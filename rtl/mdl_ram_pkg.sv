// ASAP7 SRAM macros used by the RAM wrapper
package mdl_ram_pkg;

  typedef enum logic [1:0] {
    MACRO_256X64 = 2'd0,
    MACRO_512X8  = 2'd1,
    MACRO_256X32 = 2'd2
  } ram_macro_e;

  // Arrays up to this many bits stay in flops
  localparam int unsigned FLOP_MAX_BITS = 4096;

  function automatic int unsigned macro_depth(ram_macro_e macro);
    case (macro)
      MACRO_256X64: return 256;
      MACRO_512X8:  return 512;
      MACRO_256X32: return 256;
      default:      return 256;
    endcase
  endfunction

  function automatic int unsigned macro_width(ram_macro_e macro);
    case (macro)
      MACRO_256X64: return 64;
      MACRO_512X8:  return 8;
      MACRO_256X32: return 32;
      default:      return 64;
    endcase
  endfunction

  // Macro for the bits left over beside the 64-bit columns
  function automatic ram_macro_e remainder_macro(int unsigned bits);
    if (bits <= 8) begin
      return MACRO_512X8;
    end else if (bits <= 32) begin
      return MACRO_256X32;
    end
    return MACRO_256X64;
  endfunction

endpackage
