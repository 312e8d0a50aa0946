"""Iteration pool"""


class IterationPool:
    """Credits of one TB, granted to code blocks in index order."""

    def __init__(self, max_iter, iter_cap, enabled):
        self.max_iter = max_iter
        self.iter_cap = iter_cap
        self.enabled = enabled
        self.balance = 0

    def extra_allowed(self):
        """Iterations past max_iter that the next code block may run if it stays unconverged."""
        if not self.enabled:
            return 0
        return max(0, min(self.iter_cap - self.max_iter, self.balance))

    def finish(self, iterations):
        self.balance += self.max_iter - iterations


def decode_tb(blocks, max_iter, iter_cap, enabled, decode_one):
    """Decode the code blocks of a TB in index order; decode_one(block, extra) returns a result dict."""
    pool = IterationPool(max_iter, iter_cap, enabled)
    results = []
    for block in blocks:
        result = decode_one(block, pool.extra_allowed())
        pool.finish(result["iterations"])
        results.append(result)
    return results
