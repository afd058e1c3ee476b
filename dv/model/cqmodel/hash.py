"""Alloc-ID bucket hashes of the alloc-ID map."""

MULTIPLIER0 = 0x225
MULTIPLIER1 = 0x489


def _hash(alloc_id, id_w, bucket_w, shift, multiplier):
    if not 1 <= bucket_w <= id_w:
        raise ValueError(f"bucket width {bucket_w} outside 1..{id_w}")
    if not 0 <= alloc_id < (1 << id_w):
        raise ValueError(f"alloc-ID {alloc_id} does not fit {id_w} bits")
    mask = (1 << id_w) - 1
    folded = alloc_id ^ (alloc_id >> shift)
    product = (folded * multiplier) & mask
    return product >> (id_w - bucket_w)


def bucket0(alloc_id, id_w, bucket_w):
    """Bucket of the alloc-ID in half 0."""
    return _hash(alloc_id, id_w, bucket_w, id_w // 2, MULTIPLIER0)


def bucket1(alloc_id, id_w, bucket_w):
    """Bucket of the alloc-ID in half 1."""
    return _hash(alloc_id, id_w, bucket_w, (2 * id_w) // 3, MULTIPLIER1)
