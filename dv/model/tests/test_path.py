from bwmodel import path


def test_probe_sets():
    tile = path.Tile(32, 32, 8, 0, 0)
    assert tile.probes == [(0, 0), (7, 0), (0, 7), (7, 7), (1, 1), (5, 5)]
    tile = path.Tile(32, 32, 32, 0, 0)
    assert tile.probes[4:] == [(15, 15), (15, 4), (4, 15), (26, 15), (15, 26), (4, 4)]
    tile = path.Tile(33, 3, 4, 8, 0)  # one column, three rows
    assert tile.probes == [(32, 0), (32, 2)]
    tile = path.Tile(18, 16, 16, 1, 0)  # two columns: one subgrid column is empty
    assert len(set(tile.probes)) == len(tile.probes)
    assert all(tile.x0 <= x < tile.x0 + tile.w and tile.y0 <= y < tile.y0 + tile.h for x, y in tile.probes)
    for side, count in ((4, 4), (8, 6), (16, 8), (32, 10)):
        assert len(path.Tile(64, 64, side, 1, 1).probes) == count


def test_queue_and_slots_cover_the_map():
    for width, height, side in ((13, 9, 4), (48, 40, 16), (64, 48, 32), (7, 30, 8)):
        slots = []
        columns = (width + side - 1) // side
        before = 0
        for ty in range((height + side - 1) // side):
            for tx in range(columns):
                tile = path.Tile(width, height, side, tx, ty)
                assert sorted(tile.queue) == sorted((x, y) for y in range(tile.y0, tile.y0 + tile.h)
                                                    for x in range(tile.x0, tile.x0 + tile.w))
                assert tile.queue[:len(tile.probes)] == tile.probes
                for x, y in tile.queue:
                    slot = tile.slot(x, y)
                    assert slot == before + tile.w * (y - tile.y0) + (x - tile.x0)
                    slots.append(slot)
                before += tile.w * tile.h
        assert sorted(slots) == list(range(width * height))
