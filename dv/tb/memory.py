PAGE = 4096


class SparseMemory:
    """Byte-addressed memory of 4 KiB pages, allocated on first write."""

    def __init__(self, fill=0):
        self.pages = {}
        self.fill = fill

    def _page(self, number):
        page = self.pages.get(number)
        if page is None:
            page = bytearray([self.fill]) * PAGE
            self.pages[number] = page
        return page

    def read(self, address, length):
        out = bytearray()
        while length > 0:
            number, offset = divmod(address, PAGE)
            take = min(length, PAGE - offset)
            page = self.pages.get(number)
            if page is None:
                out += bytes([self.fill]) * take
            else:
                out += page[offset:offset + take]
            address += take
            length -= take
        return bytes(out)

    def write(self, address, data):
        view = memoryview(bytes(data))
        position = 0
        while position < len(view):
            number, offset = divmod(address + position, PAGE)
            take = min(len(view) - position, PAGE - offset)
            self._page(number)[offset:offset + take] = view[position:position + take]
            position += take

    def write_strobed(self, address, data, strobes):
        # address is the beat address, aligned to the data width
        if strobes == (1 << len(data)) - 1:
            self.write(address, data)
            return
        lane = 0
        while lane < len(data):
            if strobes >> lane & 1:
                end = lane
                while end < len(data) and strobes >> end & 1:
                    end += 1
                self.write(address + lane, data[lane:end])
                lane = end
            else:
                lane += 1

    def read_u32(self, address):
        return int.from_bytes(self.read(address, 4), "little")

    def read_u64(self, address):
        return int.from_bytes(self.read(address, 8), "little")

    def write_u32(self, address, value):
        self.write(address, value.to_bytes(4, "little"))

    def write_u64(self, address, value):
        self.write(address, value.to_bytes(8, "little"))


class FlatMemory(SparseMemory):
    """Dense memory for the DRAM buffer."""

    def __init__(self, size, fill=0):
        super().__init__(fill)
        self.size = size
        self.data = bytearray([fill]) * size

    def read(self, address, length):
        return bytes(self.data[address:address + length])

    def write(self, address, data):
        self.data[address:address + len(data)] = data
