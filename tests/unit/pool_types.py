"""Python views of the pool port's packed structs (iv_pkg), for the pool unit
benches: pack a request, grant or response into an integer and back. Fields
are listed most significant first, as in the package."""
from types import SimpleNamespace

REG_ADDR_W = 13
CODE_W = 72
DATA_W = 64

# src_e, in fixed priority order.
SRC_INIT, SRC_FIX, SRC_SCRUB, SRC_WQ, SRC_BUS, SRC_CMD, SRC_GS = range(7)
NUM_SRC = 7
SRC_NAMES = ("init", "fix", "scrub", "wq", "bus", "cmd", "gs")


class PackedStruct:
    def __init__(self, name, fields):
        self.name = name
        self.fields = fields  # [(field, width)], most significant first
        self.width = sum(width for _, width in fields)

    def pack(self, **values):
        unknown = set(values) - {field for field, _ in self.fields}
        if unknown:
            raise KeyError(f"{self.name} has no field {sorted(unknown)}")
        word = 0
        for field, width in self.fields:
            value = int(values.get(field, 0))
            if value < 0 or value >> width:
                raise ValueError(f"{self.name}.{field} = {value} does not fit {width} bits")
            word = (word << width) | value
        return word

    def unpack(self, word):
        values = {}
        for field, width in reversed(self.fields):
            values[field] = word & ((1 << width) - 1)
            word >>= width
        return SimpleNamespace(**values)


CMD_TAG = PackedStruct("cmd_tag_t", [
    ("chan", 3), ("opnd", 2), ("dest", REG_ADDR_W), ("first", 1), ("last", 1), ("step_end", 1)])

POOL_REQ = PackedStruct("pool_req_t", [
    ("we", 1), ("addr", REG_ADDR_W), ("wdata", CODE_W), ("tag", CMD_TAG.width)])

POOL_GRANT = PackedStruct("pool_grant_t", [
    ("valid", 1), ("src", 3), ("we", 1), ("addr", REG_ADDR_W), ("wdata", CODE_W),
    ("tag", CMD_TAG.width)])

POOL_RSP = PackedStruct("pool_rsp_t", [
    ("valid", 1), ("src", 3), ("addr", REG_ADDR_W), ("tag", CMD_TAG.width), ("data", DATA_W),
    ("codeword", CODE_W), ("corrected", 1), ("uncorrectable", 1), ("syndrome", 8), ("stale", 1)])


def grant_of(src, request):
    """The pool_grant_t the arbiter should produce for `request` (a packed
    pool_req_t) from requester `src`."""
    fields = POOL_REQ.unpack(request)
    return POOL_GRANT.pack(valid=1, src=src, we=fields.we, addr=fields.addr, wdata=fields.wdata,
                           tag=fields.tag)


def check_width(handle, struct):
    """Fail when an HDL port's width differs from the Python layout."""
    assert len(handle) == struct.width, (
        f"{handle._name} is {len(handle)} bits, {struct.name} is {struct.width} in the test")
