#!/usr/bin/env python3
# Floorplan of the whole design for the layout estimate of synthesis

import re
import sys
from pathlib import Path

# Tiles of one group's layout, 400 um, with the shared units in the middle of the bottom row.
# Synthesis builds each group apart without the floorplan, so only the shared units' regions
# and the pins act on the estimate; the groups' regions record where their layouts go.
TILE = 400_000  # DEF units, 1000 per um
GROUP_TILES = [(0, 0), (2, 0), (0, 1), (1, 1), (2, 1), (0, 2), (1, 2), (2, 2)]
SHARED_TILE = (1, 0)
# Units in the upper and the lower half of the shared tile
CORE_UNITS = ["u_time_base", "u_trigger_unit", "u_event_builder", "u_reset_ctrl"]
PORT_UNITS = ["u_regs", "u_readout", "u_throttle"]
PIN_HALF = 20  # pin shape half width, DEF units


# Only the chip's digital ports are placed; those towards the tap-latch macros are left for
# placement next to their group
def widths(rtl_dir):
    """Port widths of the digital ports, from the packages' named widths."""
    text = (rtl_dir / "rbt_pkg.sv").read_text() + (rtl_dir / "rbt_reg_pkg.sv").read_text()
    value = {name: int(number) for name, number in
             re.findall(r"localparam int unsigned (\w+) = (\d+);", text)}
    return [
        ("clk_fast_i", 1, "INPUT"), ("rst_fast_ni", 1, "INPUT"),
        ("clk_core_i", 1, "INPUT"), ("rst_core_ni", 1, "INPUT"),
        ("timing_valid_i", 1, "INPUT"), ("timing_msg_i", value["DATA_W"], "INPUT"),
        ("busy_o", 1, "OUTPUT"),
        ("m_axis_tdata_o", value["DATA_W"], "OUTPUT"), ("m_axis_tvalid_o", 1, "OUTPUT"),
        ("m_axis_tready_i", 1, "INPUT"), ("m_axis_tlast_o", 1, "OUTPUT"),
        ("psel_i", 1, "INPUT"), ("penable_i", 1, "INPUT"), ("pwrite_i", 1, "INPUT"),
        ("paddr_i", value["APB_ADDR_W"], "INPUT"), ("pwdata_i", value["APB_DATA_W"], "INPUT"),
        ("pstrb_i", 4, "INPUT"), ("pprot_i", 3, "INPUT"),
        ("prdata_o", value["APB_DATA_W"], "OUTPUT"), ("pready_o", 1, "OUTPUT"),
        ("pslverr_o", 1, "OUTPUT"), ("irq_o", 1, "OUTPUT"),
    ]


def rect(tile, bottom=0.0, top=1.0):
    """A tile, or the band of it between two shares of its height."""
    x, y = tile
    return (f"( {x * TILE} {int((y + bottom) * TILE)} )"
            f" ( {(x + 1) * TILE} {int((y + top) * TILE)} )")


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: rbt_top_floorplan.py RTL_DIR")
    ports = widths(Path(sys.argv[1]))
    bits = [(f"{name}[{bit}]" if width > 1 else name, direction)
            for name, width, direction in ports for bit in range(width)]
    out = ["VERSION 5.8 ;", 'DIVIDERCHAR "/" ;', 'BUSBITCHARS "[]" ;', "DESIGN rbt_top ;",
           "UNITS DISTANCE MICRONS 1000 ;", f"DIEAREA ( 0 0 ) ( {3 * TILE} {3 * TILE} ) ;"]
    regions = [(f"group{g}", rect(tile)) for g, tile in enumerate(GROUP_TILES)]
    regions.append(("core", rect(SHARED_TILE, 0.5, 1.0)))
    regions.append(("ports", rect(SHARED_TILE, 0.0, 0.5)))
    out.append(f"REGIONS {len(regions)} ;")
    out += [f"- {name}_area {box} ;" for name, box in regions]
    out.append("END REGIONS")
    # Digital ports spread evenly along the bottom edge of the shared tile
    out.append(f"PINS {len(bits)} ;")
    step = TILE // (len(bits) + 1)
    for index, (name, direction) in enumerate(bits):
        x = SHARED_TILE[0] * TILE + (index + 1) * step
        out.append(f"- {name} + NET {name} + DIRECTION {direction} + USE SIGNAL"
                   f" + LAYER M4 ( {-PIN_HALF} 0 ) ( {PIN_HALF} {2 * PIN_HALF} )"
                   f" + PLACED ( {x} 0 ) N ;")
    out.append("END PINS")
    groups = [(f"group{g}", [f"gen_group[{g}].u_group.*"]) for g in range(len(GROUP_TILES))]
    groups.append(("core", [f"{unit}.*" for unit in CORE_UNITS]))
    groups.append(("ports", [f"{unit}.*" for unit in PORT_UNITS]))
    out.append(f"GROUPS {len(groups)} ;")
    out += [f"- {name} {' '.join(patterns)} + REGION {name}_area ;" for name, patterns in groups]
    out.append("END GROUPS")
    out.append("END DESIGN")
    print("\n".join(out))


if __name__ == "__main__":
    main()
