"""Tile choice for the SRAM wrappers, from the macro footprints (LEF size plus a 2 um halo
on each side)."""

ONE_PORT = {  # name: (depth, width, width um, height um)
    "2048x39": (2048, 39, 20.330, 166.600),
    "256x256": (256, 256, 33.250, 84.000),
    "256x32": (256, 32, 8.360, 42.000),
    "256x34": (256, 34, 8.930, 42.000),
    "128x64": (128, 64, 16.720, 21.600),
    "64x256": (64, 256, 33.250, 46.800),
    "64x28": (64, 28, 14.630, 6.000),
    "64x25": (64, 25, 13.110, 6.000),
    "64x21": (64, 21, 5.510, 11.200),
}
TWO_PORT = {
    "128x64": (128, 64, 8.360, 33.600),
    "64x64": (64, 64, 8.360, 28.000),
    "32x46": (32, 46, 6.080, 16.800),
}


def choose(two_port, depth, width):
    """(macro name, rows, columns), or None for a flop array."""
    if depth * width <= 4096:
        return None
    best = None
    for name, (macro_depth, macro_width, size_x, size_y) in (TWO_PORT if two_port
                                                             else ONE_PORT).items():
        rows = -(-depth // macro_depth)
        columns = -(-width // macro_width)
        area = rows * columns * round((size_x + 4) * (size_y + 4) * 1000)
        key = (area, rows * columns)
        if best is None or key < best[0]:
            best = (key, name, rows, columns)
    return best[1:]
